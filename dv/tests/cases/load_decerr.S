#include "sct.inc"

// A coalesced load of one line whose third beat answers DECERR traps CTA 0 with cause 7 on lanes
// 16 to 23, which take their words from that beat. CTA 1 loads another line and completes.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_LANE
  sct.id a1, SCT_ID_CTA
  la s0, source
  slli t0, a1, 7
  add s0, s0, t0
  slli t0, a0, 2
  add s0, s0, t0
  lw a2, 0(s0)
  addi a2, a2, 3
  la s1, results
  add s1, s1, t0
  slli t0, a1, 7
  add s1, s1, t0
  sw a2, 0(s1)
  exit

  .data
  .align 7
source:
  .set n, 0
  .rept 64
  .word n * 5 + 7
  .set n, n + 1
  .endr

  .bss
  .align 7
results:
  .space 256

  sct_rderr source + 64, source + 96, 3
  sct_launch kernel, 0, 32, 32
  sct_launch kernel, 1, 32, 32
  sct_expect_done 0, 1, 7
  sct_expect_done 1, 0
  sct_expect_word results + 128 + 4 * 31, 63 * 5 + 10
