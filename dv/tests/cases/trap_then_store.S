#include "sct.inc"

// CTA 0 loads a line whose beats answer SLVERR 600 cycles later and, without waiting for it,
// stores new values into a clean line, a word and then one byte of it per lane. The load's access
// fault is reported when it retires, so the stores issue before the abort and may or may not
// reach memory. CTA 1 stores into its own line and completes.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_LANE
  sct.id a1, SCT_ID_CTA
  slli t0, a0, 2
  bnez a1, 1f

  // CTA 0
  la s1, bad
  add s1, s1, t0
  lw a4, 0(s1)
  la s0, out0
  add s0, s0, t0
  addi t1, a0, 100
  sw t1, 0(s0)
  addi t2, a0, 0x40
  sb t2, 1(s0)
  exit

  // CTA 1
1:
  la s0, out1
  add s0, s0, t0
  addi t1, a0, 200
  sw t1, 0(s0)
  exit

  .data
  .align 7
bad:
  .set n, 0
  .rept 32
  .word n * 7 + 2
  .set n, n + 1
  .endr
out0:
  .set n, 0
  .rept 32
  .word 0x55000000 + n
  .set n, n + 1
  .endr
out1:
  .rept 32
  .word 0
  .endr

  sct_rderr bad, bad + 128, 2
  sct_launch kernel, 0, 32, 32
  sct_launch kernel, 1, 32, 32
  sct_expect_done 0, 1, 7
  sct_expect_done 1, 0
