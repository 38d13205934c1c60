#include "sct.inc"
#include "packed.inc"

// Packed operations on pseudo-random operands from a per-thread linear congruential generator,
// split between FP16 and BF16 by a random bit of each lane, in a dynamic rounding mode that
// changes every iteration and in each static mode. Every result is compared as it retires.
#ifndef PACKED_LOOPS
#define PACKED_LOOPS 40
#endif

  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  li t0, 0x9E3779B9
  mul s1, a0, t0
  addi s1, s1, 0x5A5
  li s2, 0
  li s3, 0
  li s4, 1664525
  li s5, 1013904223
  li t1, PACKED_LOOPS

  .macro next reg
  mul s1, s1, s4
  add s1, s1, s5
  fmv.w.x \reg, s1
  .endm

  .macro ops fmt, rm
  fadd.\fmt f4, f1, f2, \rm
  fsub.\fmt f5, f2, f3, \rm
  fmul.\fmt f6, f1, f3, \rm
  fsgnjn.\fmt f7, f6, f6
  fmadd.\fmt f7, f1, f3, \rm
  fsgnj.s f8, f3, f3
  fmsub.\fmt f8, f1, f2, \rm
  fsgnjn.\fmt f9, f1, f1
  fnmsub.\fmt f9, f2, f3, \rm
  fsgnj.s f10, f4, f4
  fnmadd.\fmt f10, f2, f1, \rm
  fadd.\fmt f11, f1, f9, \rm
  fcvt.\fmt\().s f12, f1, f2, \rm
  .endm

  .macro plain fmt
  fsgnj.\fmt f13, f1, f2
  fsgnjx.\fmt f14, f2, f3
  fmin.\fmt f15, f1, f2
  fmax.\fmt f16, f3, f1
  fmin.\fmt f17, f9, f1
  flt.\fmt t2, f1, f2
  fle.\fmt t3, f3, f3
  feq.\fmt t4, f1, f9
  fcvt.s.\fmt f18, f4, 0
  fcvt.s.\fmt f19, f7, 1
  .endm

loop:
  next f1
  next f2
  next f3
  li t0, 5
  remu t0, t1, t0
  fsrm t0
  cb.add 0
  srli t0, s1, 31
  beqz t0, 1f
  ops h2, 7
  plain h2
  j 2f
1:
  ops bf2, 7
  plain bf2
2:
  cb.wait 0
  frflags t0
  or s2, s2, t0
  xor s3, s3, t2
  fsflags x0

  // STATIC MODES ON EVERY FIFTH ITERATION
  li t0, 5
  remu t0, t1, t0
  bnez t0, 3f
  .irp mode, 0, 1, 2, 3, 4
  ops h2, \mode
  ops bf2, \mode
  .endr
  frflags t0
  slli t0, t0, 5
  or s2, s2, t0
  fsflags x0
3:
  addi t1, t1, -1
  bnez t1, loop

  la t0, results
  slli t2, a0, 3
  add t0, t0, t2
  sw s2, 0(t0)
  sw s3, 4(t0)
  exit

  .bss
  .align 7
results:
  .space 8 * 128

  sct_launch kernel, 0, 128, 64
  sct_expect_done 0, 0
