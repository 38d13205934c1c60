#include "sct.inc"

// Invalid launches are rejected with cause 13 and the valid CTA between them runs.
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
  .space 512

  sct_launch kernel + 2, 10, 32, 32
  sct_launch kernel, 11, 0, 32
  sct_launch kernel, 12, 1025, 32
  sct_launch kernel, 13, 32, 12
  sct_launch kernel, 14, 32, 72
  sct_launch kernel, 15, 32, 0
  sct_launch kernel, 16, 32, 32, 65537
  sct_launch kernel, 17, 40, 32
  sct_expect_done 10, 2, 13
  sct_expect_done 11, 2, 13
  sct_expect_done 12, 2, 13
  sct_expect_done 13, 2, 13
  sct_expect_done 14, 2, 13
  sct_expect_done 15, 2, 13
  sct_expect_done 16, 2, 13
  sct_expect_done 17, 0
