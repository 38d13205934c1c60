#include "sct.inc"

// Sixteen one-warp CTAs spin long enough to hold every CTA slot, and with it every CTA barrier, at
// once. The seventeenth finds warp slots, register granules and shared memory free but no CTA
// slot, so its launch waits until the first CTA completes.
  .section .text.kernel
  .globl kernel
kernel:
  // R = 8 leaves x1 to x3
  li x2, 200
1:
  addi x2, x2, -1
  bnez x2, 1b
  sct.id x1, SCT_ID_CTA
  slli x1, x1, 7
  la x3, results
  add x3, x3, x1
  sct.id x2, SCT_ID_TID
  slli x1, x2, 2
  add x3, x3, x1
  sct.id x1, SCT_ID_CTA
  slli x1, x1, 16
  add x2, x2, x1
  sw x2, 0(x3)
  exit

  .bss
  .align 7
results:
  .space 128 * 17

  .irp c, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16
  sct_launch kernel, \c, 32, 8
  .endr
  .irp c, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16
  sct_expect_done \c, 0
  .endr
  sct_expect_word results + 16 * 128 + 4 * 31, 0x10001F
