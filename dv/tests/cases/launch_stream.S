#include "sct.inc"

// 72 CTAs of one, two and three warps stand on the launch port one behind another, so a new
// descriptor is always offered. Their sizes follow every ordered pair of warp counts, with full
// and partial last warps, 16 or 32 registers per thread and with or without shared memory. The
// entry PC skips part of a no-op sled, which moves each CTA's completion against the launch of
// the CTAs behind it. Every thread stores its CTA and thread index, so a warp that never ran
// leaves its word at zero.
  .section .text.kernel
  .globl kernel
kernel:
  .rept 16
  nop
  .endr
sled_end:
  sct.id x5, SCT_ID_TID
  sct.id x6, SCT_ID_CTA
  slli x7, x6, 9
  la x1, results
  add x1, x1, x7
  slli x7, x5, 2
  add x1, x1, x7
  slli x7, x6, 16
  or x7, x7, x5
  addi x7, x7, 1
  sw x7, 0(x1)
  exit

  .bss
  .align 7
results:
  .space 512 * 72

  .set cta, 0
  .irp variant, 0, 1, 2, 3, 4, 5, 6, 7
  .irp warps, 1, 1, 2, 1, 3, 2, 2, 3, 3
  sct_launch sled_end - 4 * ((cta * 5) % 17), cta, 32 * \warps - 7 * (\variant & 1), 16 + 16 * ((\variant >> 1) & 1), 1024 * ((\variant >> 2) & 1)
  .set cta, cta + 1
  .endr
  .endr
  .set cta, 0
  .rept 72
  sct_expect_done cta, 0
  .set cta, cta + 1
  .endr
  sct_expect_word results + 512 * 71 + 4 * 88, (71 << 16) + 89
