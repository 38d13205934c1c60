#include "sct.inc"

// Every F operation in every rounding mode, static and dynamic, with flags read back per warp.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  andi t0, a0, 63
  slli t0, t0, 2
  la t1, operands
  add t1, t1, t0
  flw f1, 0(t1)
  flw f2, 4(t1)
  flw f3, 8(t1)
  lw a1, 0(t1)
  la s0, results
  li t0, 1024
  mul t0, a0, t0
  add s0, s0, t0

  .macro arith rm
  fadd.s f4, f1, f2, \rm
  fsw f4, 0(s0)
  fsub.s f4, f1, f3, \rm
  fsw f4, 4(s0)
  fmul.s f4, f2, f3, \rm
  fsw f4, 8(s0)
  fdiv.s f4, f1, f2, \rm
  fsw f4, 12(s0)
  fsqrt.s f4, f3, \rm
  fsw f4, 16(s0)
  fmadd.s f4, f1, f2, f3, \rm
  fsw f4, 20(s0)
  fmsub.s f4, f1, f3, f2, \rm
  fsw f4, 24(s0)
  fnmsub.s f4, f2, f3, f1, \rm
  fsw f4, 28(s0)
  fnmadd.s f4, f3, f1, f2, \rm
  fsw f4, 32(s0)
  fcvt.w.s t0, f1, \rm
  sw t0, 36(s0)
  fcvt.wu.s t0, f2, \rm
  sw t0, 40(s0)
  fcvt.s.w f4, a1, \rm
  fsw f4, 44(s0)
  fcvt.s.wu f4, a1, \rm
  fsw f4, 48(s0)
  frflags t0
  sw t0, 52(s0)
  fsflags x0
  addi s0, s0, 64
  .endm

  arith rne
  arith rtz
  arith rdn
  arith rup
  arith rmm
  fsrmi 0
  arith dyn
  fsrmi 1
  arith dyn
  fsrmi 2
  arith dyn
  fsrmi 3
  arith dyn
  fsrmi 4
  arith dyn

  // OPERATIONS WITHOUT ROUNDING
  fsgnj.s f4, f1, f2
  fsw f4, 0(s0)
  fsgnjn.s f4, f1, f3
  fsw f4, 4(s0)
  fsgnjx.s f4, f2, f3
  fsw f4, 8(s0)
  fmin.s f4, f1, f2
  fsw f4, 12(s0)
  fmax.s f4, f2, f3
  fsw f4, 16(s0)
  feq.s t0, f1, f2
  sw t0, 20(s0)
  flt.s t0, f2, f3
  sw t0, 24(s0)
  fle.s t0, f3, f1
  sw t0, 28(s0)
  fclass.s t0, f1
  sw t0, 32(s0)
  fmv.x.w t0, f2
  sw t0, 36(s0)
  fmv.w.x f4, a1
  fsw f4, 40(s0)
  frflags t0
  sw t0, 44(s0)
  li t1, 0x85
  csrrw t0, fcsr, t1
  sw t0, 48(s0)
  csrrci t0, frm, 1
  sw t0, 52(s0)
  csrrs t0, fflags, a0
  sw t0, 56(s0)
  frcsr t0
  sw t0, 60(s0)
  exit

  .data
  .align 7
operands:
  .word 0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7FA00000, 0x00000001, 0x807FFFFF
  .word 0x00800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x3F800000, 0xBF800000, 0x3F800001, 0x3F7FFFFF, 0x4B000001
  .word 0x4F000000, 0xCF000000, 0x4F800000, 0x3F000000, 0xBF400000, 0x40200000, 0x34000000, 0x33800000
  .word 0x40490FDB, 0xC0490FDB, 0x3EAAAAAB, 0x42F6E979, 0xC2F6E979, 0x501502F9, 0x0C000000, 0x8C000001
  .word 0x3DCCCCCD, 0xBDCCCCCD, 0x447A0000, 0xC47A0000, 0x4CBEBC20, 0xCCBEBC20, 0x00000FFF, 0x80000FFF
  .word 0x3F801000, 0x3F7FF000, 0x4EFFFFFF, 0xCEFFFFFF, 0x4F7FFFFF, 0x5F000000, 0xDF000000, 0x3FC00000
  .word 0x12345678, 0x9ABCDEF0, 0x7E000000, 0xFE000000, 0x01000000, 0x81000000, 0x41200000, 0xC1200000
  .word 0x3F8CCCCD, 0x3F866666, 0x40000000, 0x40400000, 0x40800000, 0x40A00000, 0x00400000, 0x80400000
  .word 0, 0, 0, 0

  .bss
  .align 7
results:
  .space 1024 * 64

  sct_launch kernel, 3, 64, 32
  sct_expect_done 3, 0
