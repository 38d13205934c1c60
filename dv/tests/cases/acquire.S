#include "sct.inc"

// A line is installed with a stale word (the harness changes it just after the refill's AR);
// an acquire AMO must make the next load of that line see the new value.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a1, SCT_ID_LANE
  la s0, data
  slli t0, a1, 2
  add s0, s0, t0
  lw a2, 0(s0)
  addi a4, a2, 1
  la t1, flag
  li t2, 1
  amoadd.w.aq a5, t2, (t1)
  lw a3, 0(s0)
  la s1, results
  add s1, s1, t0
  sw a4, 0(s1)
  sw a3, 128(s1)
  exit

  .data
  .align 7
data:
  .set n, 0
  .rept 32
  .word 0x2000 + n
  .set n, n + 1
  .endr
  .align 7
flag:
  .word 0

  .bss
  .align 7
results:
  .space 256

  sct_poke_on_ar data, 5, data + 12, 0xCAFE
  sct_launch kernel, 0, 32, 32
  sct_expect_done 0, 0
  sct_expect_word results + 12, 0x2004
  sct_expect_word results + 128 + 12, 0xCAFE
  sct_expect_word flag, 32
