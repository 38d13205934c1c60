#include "sct.inc"

// Warps 0 to 5 each send 32 atomic lanes per instruction, four instructions in a row, to
// words of their own line, and the atomic port answers after 200 cycles and takes a request in
// only half the cycles, so the L1D's atomic tracker is full for most of the kernel. Warps 6 and
// 7 load and store other lines meanwhile and must not be held up for good by the full tracker.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_LANE
  sct.id a2, SCT_ID_WARP
  slli t1, a1, 2
  li a4, 4
  li a5, 0
  li t0, 6
  bgeu a2, t0, 2f

  // WARPS 0 TO 5: ATOMICS
  la s0, counters
  slli t0, a0, 2
  add s0, s0, t0
1:
  amoadd.w a3, a4, (s0)
  add a5, a5, a3
  addi a4, a4, -1
  bnez a4, 1b
  j 3f

  // WARPS 6 AND 7: LOADS AND STORES
2:
  la s0, other
  slli t0, a2, 9
  add s0, s0, t0
  add s0, s0, t1
21:
  lw a3, 0(s0)
  add a5, a5, a3
  addi a3, a3, 1
  sw a3, 0(s0)
  addi s0, s0, 128
  addi a4, a4, -1
  bnez a4, 21b

3:
  la s1, results
  slli t0, a0, 2
  add s1, s1, t0
  sw a5, 0(s1)
  exit

  .bss
  .align 7
counters:
  .space 6 * 128
other:
  .space 8 * 512
results:
  .space 1024

  sct_fill counters, 6 * 128, 79
  sct_fill other, 8 * 512, 83
  sct_launch kernel, 0, 256, 32
  sct_expect_done 0, 0
