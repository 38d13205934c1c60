#include "sct.inc"

// Warp 0 stores to lines whose refills are still in flight, so the stores are refused and wait,
// while warp 1 waits at the CTA barrier for it.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a2, SCT_ID_WARP
  la s0, data
  sct.id t0, SCT_ID_LANE
  slli t0, t0, 7
  add s0, s0, t0
  bnez a2, 1f
  lw a3, 0(s0)
  addi a4, a0, 5
  sw a4, 4(s0)
  lw a5, 4(s0)
  add a3, a3, a5
  sw a3, 8(s0)
1:
  bar.sync
  lw a3, 8(s0)
  la s1, results
  slli t0, a0, 2
  add s1, s1, t0
  sw a3, 0(s1)
  exit

  .bss
  .align 7
data:
  .space 32 * 128
results:
  .space 256

  sct_fill data, 32 * 128, 3
  sct_launch kernel, 0, 64, 32
  sct_expect_done 0, 0
