#include "sct.inc"

// Eight warps each gather 32 lines with the MSHRs full; one line answers SLVERR, so the CTA aborts
// with misses and replays in flight. A second CTA then runs on the same warp slots.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_CTA
  la s0, source
  slli t0, a0, 7
  add s0, s0, t0
  lw a2, 0(s0)
  lw a3, 64(s0)
  add a2, a2, a3
  la s1, results
  slli t0, a1, 10
  add s1, s1, t0
  slli t0, a0, 2
  add s1, s1, t0
  sw a2, 0(s1)
  exit

  .bss
  .align 7
source:
  .space 256 * 128
results:
  .space 2048

  sct_fill source, 256 * 128, 9
  sct_rderr source + 77 * 128 + 64, source + 77 * 128 + 96, 2
  sct_launch kernel, 0, 256, 32
  sct_phase
  sct_launch kernel, 1, 256, 32
  sct_expect_done 0, 1, 7
  sct_expect_done 1, 1, 7
