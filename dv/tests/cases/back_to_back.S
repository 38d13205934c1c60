#include "sct.inc"

// CTAs in sequence on the same warp slots. Each CTA first checks that its registers read zero,
// then writes one register under a divergent mask and stores it from every lane.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_CTA
  sct.id a2, SCT_ID_LANE
  la s0, results
  li t0, 1024
  mul t0, a1, t0
  add s0, s0, t0
  slli t0, a0, 2
  add s0, s0, t0

  // untouched registers read zero
  or t1, a3, a4
  or t1, t1, a5
  or t1, t1, s1
  sw t1, 0(s0)

  // partial first write of a5
  andi t0, a2, 3
  bnez t0, 1f
  addi a5, a1, 0x100
1:
  sw a5, 512(s0)

  // leave non-zero values behind for the next CTA on the slot
  li a3, -1
  li a4, 0x5A5A5A5A
  li s1, 77
  fcvt.s.w f5, a4
  fmv.x.w t0, f6
  sw t0, 256(s0)
  exit

  .bss
  .align 7
results:
  .space 1024 * 8

  .irp c, 0, 1, 2, 3, 4, 5
  sct_launch kernel, \c, 64, 32
  sct_expect_done \c, 0
  .endr
  sct_spike
