#include "sct.inc"

// A store into a line whose write response is SLVERR traps CTA 0 with cause 8 on every lane that
// wrote into that burst. CTA 1 stores into another line and completes.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_LANE
  sct.id a1, SCT_ID_CTA
  la s0, target
  slli t0, a1, 7
  add s0, s0, t0
  slli t0, a0, 2
  add s0, s0, t0
  addi t1, a0, 0x40
  sw t1, 0(s0)
  exit

  .bss
  .align 7
target:
  .space 256

  sct_wrerr target, target + 128, 2
  sct_launch kernel, 0, 32, 32
  sct_launch kernel, 1, 32, 32
  sct_expect_done 0, 1, 8
  sct_expect_done 1, 0
  sct_expect_word target + 128 + 4 * 31, 0x5F
