#include "sct.inc"

// Every ID selector in two CTAs of different sizes, stored per thread.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a5, SCT_ID_PARAM
  slli t0, a0, 5
  add s0, a5, t0
  sct.id t1, SCT_ID_LANE
  sw t1, 0(s0)
  sw a0, 4(s0)
  sct.id t1, SCT_ID_WARP
  sw t1, 8(s0)
  sct.id t1, SCT_ID_CTA
  sw t1, 12(s0)
  sct.id t1, SCT_ID_NTID
  sw t1, 16(s0)
  sw a5, 20(s0)
  sct.id t1, SCT_ID_NWARPS
  sw t1, 24(s0)
  exit

  .bss
  .align 7
block0:
  .space 32 * 70
  .align 7
block1:
  .space 32 * 33

  sct_launch kernel, 0x12345678, 70, 32, 0, block0
  sct_launch kernel, 0xFFFFFFFF, 33, 32, 0, block1
  sct_expect_done 0x12345678, 0
  sct_expect_done 0xFFFFFFFF, 0
  sct_spike
