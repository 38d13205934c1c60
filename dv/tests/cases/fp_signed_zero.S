#include "sct.inc"

// Signed zeros through the FMA pipe in every rounding mode, static and dynamic. Threads 0 to 47
// take a = +0 or -0 and c = +0 or -0 against twelve values b (zeros, normals, subnormals,
// infinities and NaNs), and threads 48 to 63 take triples whose product cancels the addend
// exactly. Each thread multiplies both ways, adds and subtracts a and b, subtracts b from itself,
// adds -b to b and runs the four fused forms, then reads the warp's flags.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  li t0, 12
  mul t0, a0, t0
  la t1, operands
  add t1, t1, t0
  flw f1, 0(t1)
  flw f2, 4(t1)
  flw f3, 8(t1)
  fsgnjn.s f7, f2, f2
  la s0, results
  slli t0, a0, 9
  add s0, s0, t0

  .macro zeros rm
  fmul.s f4, f1, f2, \rm
  fsw f4, 0(s0)
  fmul.s f4, f2, f1, \rm
  fsw f4, 4(s0)
  fadd.s f4, f1, f2, \rm
  fsw f4, 8(s0)
  fsub.s f4, f1, f2, \rm
  fsw f4, 12(s0)
  fsub.s f4, f2, f2, \rm
  fsw f4, 16(s0)
  fadd.s f4, f2, f7, \rm
  fsw f4, 20(s0)
  fmadd.s f4, f1, f2, f3, \rm
  fsw f4, 24(s0)
  fmsub.s f4, f1, f2, f3, \rm
  fsw f4, 28(s0)
  fnmadd.s f4, f1, f2, f3, \rm
  fsw f4, 32(s0)
  fnmsub.s f4, f1, f2, f3, \rm
  fsw f4, 36(s0)
  frflags t0
  sw t0, 40(s0)
  fsflags x0
  addi s0, s0, 48
  .endm

  zeros rne
  zeros rtz
  zeros rdn
  zeros rup
  zeros rmm
  fsrmi 0
  zeros dyn
  fsrmi 1
  zeros dyn
  fsrmi 2
  zeros dyn
  fsrmi 3
  zeros dyn
  fsrmi 4
  zeros dyn
  exit

  .data
  .align 7
operands:
  .irp c, 0x00000000, 0x80000000
  .irp a, 0x00000000, 0x80000000
  .irp b, 0x00000000, 0x80000000, 0x3FC00000, 0xBFC00000, 0x00000001, 0x807FFFFF, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7FA00000, 0xFFC00001, 0x7F7FFFFF
  .word \a, \b, \c
  .endr
  .endr
  .endr
  // exact cancellation of product and addend, then zero times a normal and infinities
  .word 0x3FC00000, 0x3FC00000, 0xC0100000
  .word 0x3FC00000, 0xBFC00000, 0x40100000
  .word 0xBFC00000, 0xBFC00000, 0x40100000
  .word 0x00000003, 0x40000000, 0x80000006
  .word 0x80000003, 0x40000000, 0x80000006
  .word 0x7F7FFFFF, 0x3F800000, 0xFF7FFFFF
  .word 0x7F7FFFFF, 0xBF800000, 0xFF7FFFFF
  .word 0x00800000, 0x3F000000, 0x80400000
  .word 0x5F000000, 0x5F000000, 0xFE800000
  .word 0x1F800000, 0x1F800000, 0x80200000
  .word 0x3F800000, 0x3F800000, 0xBF800000
  .word 0x40490FDB, 0x3F800000, 0xC0490FDB
  .word 0x3FC00000, 0x80000000, 0x00000000
  .word 0xBFC00000, 0x00000000, 0x80000000
  .word 0x7F800000, 0x00000000, 0x3F800000
  .word 0x7F800000, 0x7F800000, 0xFF800000

  .bss
  .align 7
results:
  .space 64 * 512

  sct_launch kernel, 5, 64, 32
  sct_expect_done 5, 0
