#include "sct.inc"

// Warp 0 stores a line whose write response is SLVERR, then at once a store with lanes 3 and 9
// misaligned and the other lanes aligned in a clean line. The first store's response comes back
// long after the second store reaches the LSU. Which of the two traps is reported follows their
// retirement order, which the harness sees.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_LANE
  la s0, target
  slli t0, a0, 2
  add s0, s0, t0
  sw a0, 0(s0)
  addi s1, s0, 256
  // lanes 3 and 9 one halfword further, without a branch
  addi t1, a0, -3
  seqz t1, t1
  addi t2, a0, -9
  seqz t2, t2
  or t1, t1, t2
  slli t1, t1, 1
  add s1, s1, t1
  sw a0, 0(s1)
  exit

  // The second store writes each lane's index, which its line already holds, so memory is the
  // same whether or not it lands after the trap.
  .data
  .align 7
target:
  .space 256
  .set n, 0
  .rept 32
  .word n
  .set n, n + 1
  .endr
  .space 128

  sct_wrerr target, target + 128, 2
  sct_launch kernel, 0, 32, 32
  sct_expect_done 0, 1, 8
