#include "sct.inc"

// Divide credits across a divide without a result, a trapping divide and an abort. Every warp
// runs independent divides, one of them into x0. Warp 3 of CTA 0 stops after two iterations on a
// divide that names x16, outside its registers, so CTA 0 traps with cause 2 while its other warps
// have divides issued and held at issue. CTA 1 runs on. In the Small build CTA 2 fits only once
// a CTA has left, so it runs its divides after the abort and hangs if a credit was lost.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_WARP
  sct.id a2, SCT_ID_CTA
  la s0, results
  slli t0, a2, 9
  add s0, s0, t0
  slli t0, a0, 2
  add s0, s0, t0
  addi a3, a0, 3
  li a4, -123457
  xor a5, a0, a4
  li s1, 12
  bnez a2, 1f
  li t0, 3
  bne a1, t0, 1f
  li s1, 2

  // DIVIDE LOOP
  // Thread 0 divides by zero in the rem.
1:
  div x0, a4, a3
  divu x1, a5, a3
  rem x2, a4, a0
  remu x3, a5, a3
  div x4, a5, a3
  addi a3, a3, 7
  addi s1, s1, -1
  bnez s1, 1b

  bnez a2, 2f
  li t0, 3
  bne a1, t0, 2f
  div x16, a4, a3
2:
  add t1, x1, x2
  add t1, t1, x3
  add t1, t1, x4
  sw t1, 0(s0)
  exit

  .bss
  .align 7
results:
  .space 512 * 3

  sct_launch kernel, 0, 128, 32
  sct_launch kernel, 1, 128, 32
  sct_launch kernel, 2, 128, 32
  sct_expect_done 0, 1, 2
  sct_expect_done 1, 0
  sct_expect_done 2, 0
