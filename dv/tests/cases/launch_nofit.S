#include "sct.inc"

// Launches that can never fit the Small build are rejected with cause 14, after an invalid one
// that would not fit either; the valid CTAs around them run.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_CTA
  la s0, results
  slli t0, a0, 2
  add s0, s0, t0
  sw a1, 0(s0)
  exit

  .bss
  .align 7
results:
  .space 2048

  sct_launch kernel, 20, 32, 32
  sct_launch kernel, 21, 32, 32, 16385
  sct_launch kernel, 22, 257, 8
  sct_launch kernel + 1, 23, 257, 8, 20000
  sct_launch kernel, 24, 256, 32, 16384
  sct_expect_done 20, 0
  sct_expect_done 21, 2, 14
  sct_expect_done 22, 2, 14
  sct_expect_done 23, 2, 13
  sct_expect_done 24, 0
