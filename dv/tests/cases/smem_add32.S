#include "sct.inc"

// One converged warp, with no branch before it, runs a shared atomic add of all 32 lanes on one
// shared word. The lanes are performed in lane order, so lane i receives the sum of 1 to i.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_LANE
  sts.w zero, 0(zero)
  addi t1, a1, 1
  amos.add a2, t1, zero
  lds.w a3, 0(zero)
  la s0, results
  slli t0, a0, 2
  add s0, s0, t0
  sw a2, 0(s0)
  sw a3, 128(s0)
  exit

  .bss
  .align 7
results:
  .space 256

  sct_launch kernel, 0, 32, 32, 128
  sct_expect_done 0, 0
  sct_expect_word results + 4 * 31, 496
  sct_expect_word results + 128, 528
