#include "sct.inc"

// Four CTAs of four warps with 64 registers take every register granule: one fills the Small
// build's partition, so the second waits for granules with four warp slots free, and in the Large
// build the four fill both partitions. The last CTA needs one warp and one granule, finds warp
// slots, a CTA slot and shared memory free but no granule, and launches only after a CTA ends.
  .section .text.kernel
  .globl kernel
kernel:
  // R = 8 leaves x1 to x3
  li x2, 100
1:
  addi x2, x2, -1
  bnez x2, 1b
  sct.id x1, SCT_ID_CTA
  slli x1, x1, 9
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
  .space 512 * 5

  sct_launch kernel, 0, 128, 64
  sct_launch kernel, 1, 128, 64
  sct_launch kernel, 2, 128, 64
  sct_launch kernel, 3, 128, 64
  sct_launch kernel, 4, 32, 8
  .irp c, 0, 1, 2, 3, 4
  sct_expect_done \c, 0
  .endr
  sct_expect_word results + 4 * 512 + 4 * 31, 0x4001F
