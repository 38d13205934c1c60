#include "sct.inc"

// If/else, loops with per-lane trip counts and nested divergence closed by convergence barriers.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_LANE
  la s0, results
  slli t0, a0, 5
  add s0, s0, t0

  // IF/ELSE
  cb.add 0
  andi t0, a1, 1
  beqz t0, 1f
  li a2, 100
  addi a2, a2, 7
  j 2f
1:
  li a2, 200
  slli a2, a2, 1
2:
  cb.wait 0
  sw a2, 0(s0)

  // LOOP WITH A TRIP COUNT PER LANE
  cb.add 1
  andi t1, a0, 7
  addi t1, t1, 1
  li a3, 0
3:
  add a3, a3, t1
  addi t1, t1, -1
  bnez t1, 3b
  cb.wait 1
  sw a3, 4(s0)

  // NESTED DIVERGENCE
  cb.add 2
  li a4, 0
  andi t0, a1, 2
  beqz t0, 5f
  cb.add 3
  andi t1, a1, 4
  beqz t1, 4f
  addi a4, a4, 11
  j 6f
4:
  addi a4, a4, 13
6:
  cb.wait 3
  addi a4, a4, 100
  j 7f
5:
  andi t1, a1, 8
  beqz t1, 7f
  addi a4, a4, 17
7:
  cb.wait 2
  sw a4, 8(s0)

  // NESTED LOOPS
  li a5, 0
  andi t1, a1, 3
8:
  andi t2, a0, 5
9:
  addi a5, a5, 3
  addi t2, t2, -1
  bgez t2, 9b
  addi t1, t1, -1
  bgez t1, 8b
  sw a5, 12(s0)

  // JALR TO PER-LANE TARGETS
  la t0, targets
  andi t1, a1, 3
  slli t1, t1, 2
  add t0, t0, t1
  lw t0, 0(t0)
  jalr ra, t0, 0
  sw a2, 16(s0)
  sw ra, 20(s0)
  exit

target0:
  addi a2, a2, 1
  ret
target1:
  addi a2, a2, 2
  ret
target2:
  addi a2, a2, 3
  ret
target3:
  addi a2, a2, 4
  ret

  .data
  .align 4
targets:
  .word target0, target1, target2, target3

  .bss
  .align 7
results:
  .space 32 * 80

  sct_launch kernel, 1, 80, 32
  sct_expect_done 1, 0
  sct_spike
