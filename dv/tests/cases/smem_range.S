#include "sct.inc"

// A shared access past the CTA's shared bytes traps with cause 10.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a1, SCT_ID_LANE
  slli t0, a1, 6
  sts.w a1, 0(t0)
  exit

  sct_launch kernel, 0, 32, 32, 1000
  sct_expect_done 0, 1, 10
