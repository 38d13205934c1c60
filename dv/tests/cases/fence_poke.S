#include "sct.inc"

// The harness changes a word behind the core a few cycles after the refill of its line leaves
// on AR; a FENCE issued while that refill is in flight must make the next load see the new value.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a1, SCT_ID_LANE
  la s0, data
  slli t0, a1, 2
  add s0, s0, t0
  lw a2, 0(s0)
  fence
  lw a3, 0(s0)
  la s1, results
  add s1, s1, t0
  sw a2, 0(s1)
  sw a3, 128(s1)
  exit

  .data
  .align 7
data:
  .set n, 0
  .rept 32
  .word 0x1000 + n
  .set n, n + 1
  .endr

  .bss
  .align 7
results:
  .space 256

  sct_poke_on_ar data, 5, data + 8, 0xBEEF
  sct_launch kernel, 0, 32, 32
  sct_expect_done 0, 0
  sct_expect_word results + 8, 0x1002
  sct_expect_word results + 128 + 8, 0xBEEF
