#include "sct.inc"
#include "packed.inc"

// The illegal encodings around the packed instructions, one CTA each, after a legal packed
// instruction; the last CTA runs the legal encodings at their edges and completes.
  .section .text.kernel

// function 00011
  .globl kernel
  .globl case0
kernel:
case0:
  fadd.h2 f1, f2, f3, 0
  .insn r 0x7B, 0, 0x0C, f1, f2, f3
  exit

// function 00110, BF16
  .globl case1
case1:
  fadd.h2 f1, f2, f3, 0
  .insn r 0x7B, 0, 0x19, f1, f2, f3
  exit

// function 01010
  .globl case2
case2:
  fadd.h2 f1, f2, f3, 0
  .insn r 0x7B, 0, 0x28, f1, f2, f3
  exit

// function 10101, BF16
  .globl case3
case3:
  fadd.h2 f1, f2, f3, 0
  .insn r 0x7B, 0, 0x55, f1, f2, f3
  exit

// function 11100
  .globl case4
case4:
  fadd.h2 f1, f2, f3, 0
  .insn r 0x7B, 0, 0x70, f1, f2, f3
  exit

// function 11111, BF16
  .globl case5
case5:
  fadd.h2 f1, f2, f3, 0
  .insn r 0x7B, 0, 0x7D, f1, f2, f3
  exit

// fmul.h2 with bit 26
  .globl case6
case6:
  fadd.h2 f1, f2, f3, 0
  .insn r 0x7B, 0, 0x12, f1, f2, f3
  exit

// fmadd.bf2 with bit 26
  .globl case7
case7:
  fadd.h2 f1, f2, f3, 0
  .insn r 0x7B, 0, 0x63, f1, f2, f3
  exit

// sign injection 011
  .globl case8
case8:
  fadd.h2 f1, f2, f3, 0
  .insn r 0x7B, 3, 0x10, f1, f2, f3
  exit

// sign injection 111, BF16
  .globl case9
case9:
  fadd.h2 f1, f2, f3, 0
  .insn r 0x7B, 7, 0x11, f1, f2, f3
  exit

// fmin/fmax 010
  .globl case10
case10:
  fadd.h2 f1, f2, f3, 0
  .insn r 0x7B, 2, 0x14, f1, f2, f3
  exit

// fmin/fmax 101, BF16
  .globl case11
case11:
  fadd.h2 f1, f2, f3, 0
  .insn r 0x7B, 5, 0x15, f1, f2, f3
  exit

// compare 011
  .globl case12
case12:
  fadd.h2 f1, f2, f3, 0
  .insn r 0x7B, 3, 0x50, x5, f2, f3
  exit

// compare 111, BF16
  .globl case13
case13:
  fadd.h2 f1, f2, f3, 0
  .insn r 0x7B, 7, 0x51, x5, f2, f3
  exit

// fadd.h2 rm 101
  .globl case14
case14:
  fadd.h2 f1, f2, f3, 0
  .insn r 0x7B, 5, 0x00, f1, f2, f3
  exit

// fmul.bf2 rm 110
  .globl case15
case15:
  fadd.h2 f1, f2, f3, 0
  .insn r 0x7B, 6, 0x09, f1, f2, f3
  exit

// fmadd.h2 rm 101
  .globl case16
case16:
  fadd.h2 f1, f2, f3, 0
  .insn r 0x7B, 5, 0x60, f1, f2, f3
  exit

// fnmadd.bf2 rm 110
  .globl case17
case17:
  fadd.h2 f1, f2, f3, 0
  .insn r 0x7B, 6, 0x6D, f1, f2, f3
  exit

// fcvt.h2.s rm 101
  .globl case18
case18:
  fadd.h2 f1, f2, f3, 0
  .insn r 0x7B, 5, 0x20, f1, f2, f3
  exit

// fcvt.s.h2 with bits 14:12 001
  .globl case19
case19:
  fadd.h2 f1, f2, f3, 0
  .insn r 0x7B, 1, 0x24, f1, f2, x0
  exit

// fcvt.s.bf2 with rs2 2
  .globl case20
case20:
  fadd.h2 f1, f2, f3, 0
  .insn r 0x7B, 0, 0x25, f1, f2, x2
  exit

// fcvt.s.h2 with rs2 31
  .globl case21
case21:
  fadd.h2 f1, f2, f3, 0
  .insn r 0x7B, 0, 0x24, f1, f2, x31
  exit

// fadd.h2 dynamic with frm 5
  .globl case22
case22:
  fadd.h2 f1, f2, f3, 0
  fsrmi 5
  fadd.h2 f1, f2, f3
  exit

// fmsub.bf2 dynamic with frm 6
  .globl case23
case23:
  fadd.h2 f1, f2, f3, 0
  fsrmi 6
  fmsub.bf2 f1, f2, f3
  exit

// fcvt.bf2.s dynamic with frm 7
  .globl case24
case24:
  fadd.h2 f1, f2, f3, 0
  fsrmi 7
  fcvt.bf2.s f1, f2, f3
  exit

// fmadd.h2 with rd, its addend, out of range
  .globl case25
case25:
  fadd.h2 f1, f2, f3, 0
  fmadd.h2 f5, f1, f2
  exit

// fadd.bf2 with rs1 out of range
  .globl case26
case26:
  fadd.h2 f1, f2, f3, 0
  fadd.bf2 f1, f6, f2
  exit

// flt.h2 with an x destination out of range
  .globl case27
case27:
  fadd.h2 f1, f2, f3, 0
  flt.h2 x5, f1, f2
  exit

// bit 26 and a register out of range
  .globl case28
case28:
  fadd.h2 f1, f2, f3, 0
  .insn r 0x7B, 0, 0x12, f5, f1, f2
  exit

// LEGAL EDGES
  .globl legal
legal:
  fadd.h2 f1, f2, f3, 4
  fmadd.bf2 f1, f2, f3, 4
  fsgnjx.h2 f1, f2, f3
  fmax.bf2 f1, f2, f3
  feq.h2 x3, f2, f3
  fcvt.s.bf2 f1, f2, 1
  fcvt.s.h2 f1, f3, 0
  fsrmi 4
  fnmsub.h2 f1, f2, f3
  fcvt.h2.s f1, f2, f3
  frcsr x2
  exit

  sct_launch case0, 0, 32, 32
  sct_expect_done 0, 1, 1
  sct_launch case1, 1, 32, 32
  sct_expect_done 1, 1, 1
  sct_launch case2, 2, 32, 32
  sct_expect_done 2, 1, 1
  sct_launch case3, 3, 32, 32
  sct_expect_done 3, 1, 1
  sct_launch case4, 4, 32, 32
  sct_expect_done 4, 1, 1
  sct_launch case5, 5, 32, 32
  sct_expect_done 5, 1, 1
  sct_launch case6, 6, 32, 32
  sct_expect_done 6, 1, 1
  sct_launch case7, 7, 32, 32
  sct_expect_done 7, 1, 1
  sct_launch case8, 8, 32, 32
  sct_expect_done 8, 1, 1
  sct_launch case9, 9, 32, 32
  sct_expect_done 9, 1, 1
  sct_launch case10, 10, 32, 32
  sct_expect_done 10, 1, 1
  sct_launch case11, 11, 32, 32
  sct_expect_done 11, 1, 1
  sct_launch case12, 12, 32, 32
  sct_expect_done 12, 1, 1
  sct_launch case13, 13, 32, 32
  sct_expect_done 13, 1, 1
  sct_launch case14, 14, 32, 32
  sct_expect_done 14, 1, 1
  sct_launch case15, 15, 32, 32
  sct_expect_done 15, 1, 1
  sct_launch case16, 16, 32, 32
  sct_expect_done 16, 1, 1
  sct_launch case17, 17, 32, 32
  sct_expect_done 17, 1, 1
  sct_launch case18, 18, 32, 32
  sct_expect_done 18, 1, 1
  sct_launch case19, 19, 32, 32
  sct_expect_done 19, 1, 1
  sct_launch case20, 20, 32, 32
  sct_expect_done 20, 1, 1
  sct_launch case21, 21, 32, 32
  sct_expect_done 21, 1, 1
  sct_launch case22, 22, 32, 32
  sct_expect_done 22, 1, 1
  sct_launch case23, 23, 32, 32
  sct_expect_done 23, 1, 1
  sct_launch case24, 24, 32, 32
  sct_expect_done 24, 1, 1
  sct_launch case25, 25, 32, 8
  sct_expect_done 25, 1, 2
  sct_launch case26, 26, 32, 8
  sct_expect_done 26, 1, 2
  sct_launch case27, 27, 32, 8
  sct_expect_done 27, 1, 2
  sct_launch case28, 28, 32, 8
  sct_expect_done 28, 1, 1
  sct_launch legal, 29, 32, 8
  sct_expect_done 29, 0
