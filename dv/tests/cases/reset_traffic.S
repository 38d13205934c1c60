#include "sct.inc"

// Every warp of four CTAs of 256 threads streams loads and stores, adds to a shared
// counter with global atomics and runs FMA and ALU work, so a reset in the middle lands with
// reads, writes and atomics in flight.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_CTA
  slli t0, a1, 8
  add a0, a0, t0
  la s0, source
  la s1, dest
  slli t0, a0, 2
  add s0, s0, t0
  add s1, s1, t0
  la t0, counter
  andi t1, a1, 3
  slli t1, t1, 2
  add a5, t0, t1
  fcvt.s.w f2, a0
  li t2, 8
1:
  lw a2, 0(s0)
  addi a2, a2, 1
  mul a3, a2, a2
  fcvt.s.w f1, a2
  fmadd.s f2, f1, f1, f2
  sw a3, 0(s1)
  addi t0, t2, -4
  bnez t0, 2f
  amoadd.w a4, a3, (a5)
2:
  li t0, 4096
  add s0, s0, t0
  add s1, s1, t0
  addi t2, t2, -1
  bnez t2, 1b
  amoadd.w a4, a2, (a5)
  fsw f2, 0(s1)
  exit

  .data
  .align 7
counter:
  .space 16

  .bss
  .align 7
source:
  .space 4096 * 8
dest:
  .space 4096 * 9

  sct_fill source, 4096 * 8, 5
  .irp cta, 0, 1, 2, 3
  sct_launch kernel, \cta, 256, 32
  sct_expect_done \cta, 0
  .endr
