#include "sct.inc"
#include "packed.inc"

// Packed FP16 and BF16 operations in every rounding mode, static and dynamic, on both sides of a
// divergent branch and then on the whole warp, with fflags read back after each group.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_LANE
  la t1, operands
  andi t0, a0, 63
  slli t0, t0, 2
  add t2, t1, t0
  flw f1, 0(t2)
  addi t0, a0, 17
  andi t0, t0, 63
  slli t0, t0, 2
  add t2, t1, t0
  flw f2, 0(t2)
  addi t0, a0, 41
  andi t0, t0, 63
  slli t0, t0, 2
  add t2, t1, t0
  flw f3, 0(t2)
  la t1, singles
  andi t0, a0, 31
  slli t0, t0, 2
  add t2, t1, t0
  flw f5, 0(t2)
  addi t0, a0, 11
  andi t0, t0, 31
  slli t0, t0, 2
  add t2, t1, t0
  flw f6, 0(t2)
  la s0, results
  slli t0, a0, 10
  add s0, s0, t0

  // Each fused form accumulates into a copy of f3.
  .macro arith fmt, rm
  fadd.\fmt f4, f1, f2, \rm
  fsw f4, 0(s0)
  fsub.\fmt f4, f1, f3, \rm
  fsw f4, 4(s0)
  fmul.\fmt f4, f2, f3, \rm
  fsw f4, 8(s0)
  fsgnj.s f4, f3, f3
  fmadd.\fmt f4, f1, f2, \rm
  fsw f4, 12(s0)
  fsgnj.s f4, f3, f3
  fmsub.\fmt f4, f1, f2, \rm
  fsw f4, 16(s0)
  fsgnj.s f4, f2, f2
  fnmsub.\fmt f4, f3, f1, \rm
  fsw f4, 20(s0)
  fsgnj.s f4, f1, f1
  fnmadd.\fmt f4, f2, f3, \rm
  fsw f4, 24(s0)
  fcvt.\fmt\().s f4, f5, f6, \rm
  fsw f4, 28(s0)
  fcvt.s.\fmt f7, f4, 0
  fsw f7, 32(s0)
  fcvt.s.\fmt f7, f1, 1
  fsw f7, 36(s0)
  frflags t0
  sw t0, 40(s0)
  fsflags x0
  addi s0, s0, 48
  .endm

  .macro plain fmt
  fsgnj.\fmt f4, f1, f2
  fsw f4, 0(s0)
  fsgnjn.\fmt f4, f2, f3
  fsw f4, 4(s0)
  fsgnjx.\fmt f4, f3, f1
  fsw f4, 8(s0)
  fmin.\fmt f4, f1, f2
  fsw f4, 12(s0)
  fmax.\fmt f4, f2, f3
  fsw f4, 16(s0)
  fle.\fmt t0, f1, f2
  sw t0, 20(s0)
  flt.\fmt t0, f2, f3
  sw t0, 24(s0)
  feq.\fmt t0, f3, f1
  sw t0, 28(s0)
  feq.\fmt t0, f1, f1
  sw t0, 32(s0)
  frflags t0
  sw t0, 36(s0)
  fsflags x0
  addi s0, s0, 48
  .endm

  // DIVERGENT: FP16 ON ODD LANES, BF16 ON EVEN LANES
  fsflags x0
  cb.add 0
  andi t0, a1, 1
  beqz t0, 1f
  arith h2, 0
  arith h2, 1
  arith h2, 2
  arith h2, 3
  arith h2, 4
  fsrmi 2
  arith h2, 7
  plain h2
  j 2f
1:
  arith bf2, 0
  arith bf2, 1
  arith bf2, 2
  arith bf2, 3
  arith bf2, 4
  fsrmi 3
  arith bf2, 7
  plain bf2
2:
  cb.wait 0

  // NESTED: A QUARTER OF THE LANES
  cb.add 1
  andi t0, a1, 6
  bnez t0, 3f
  fsrmi 4
  arith h2, 7
  arith bf2, 7
3:
  cb.wait 1

  // WHOLE WARP, EACH DYNAMIC MODE
  .irp mode, 0, 1, 2, 3, 4
  fsrmi \mode
  arith h2, 7
  arith bf2, 7
  .endr
  plain h2
  plain bf2
  frcsr t0
  sw t0, 0(s0)
  exit

  .data
  .align 7
operands:
  .word 0x00000000, 0x80008000, 0x7C00FC00, 0x7F80FF80, 0x7E007FC0, 0x7D007F81, 0x3C003F80, 0x00010001
  .word 0x03FF007F, 0x04000080, 0x7BFF7F7F, 0x3C013F81, 0xBC00BF80, 0x45004140, 0xC500C140, 0x00008000
  .word 0x80000000, 0x7FC07E00, 0x7F817D00, 0x3BFF3F7F, 0x04010081, 0xFBFFFF7F, 0x00003555, 0x5BFF5F7F
  .word 0x3CA2B18B, 0x892F902B, 0x9531985D, 0x81E74EF5, 0x1600A35A, 0x37B341A2, 0xC2183724, 0xB1FAC2BC
  .word 0xB71341D0, 0x3D69414D, 0x4EF8AA38, 0xB5C8429C, 0x3BEA4187, 0xB1E8B697, 0xBDAEBA0D, 0xBE803997
  .word 0x2E05319A, 0x329EB99B, 0xBAFDBE5C, 0xFAECBD38, 0x830E07BC, 0xBAF23FA5, 0xC5624877, 0xBA0A463F
  .word 0x428EBE99, 0x17F5E837, 0x464EB214, 0xB394FB36, 0xC5CCBE42, 0x62C33A4F, 0x30B8BEC6, 0xB3BF31E2
  .word 0x49952399, 0x3F63AF83, 0xBFE33552, 0xB8E4B461, 0xC19B469A, 0x45D8BC2C, 0x32A734D7, 0x3BBBE9EA

// binary32 sources of the conversions: NaNs, overflow of each format, ties and subnormal results
singles:
  .word 0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7FA00000, 0x3F800000, 0xBF800000
  .word 0x477FE000, 0x477FF000, 0xC77FF001, 0x7F7FFFFF, 0xFF7F8000, 0x7F7F7FFF, 0x33800000, 0x33000000
  .word 0xB3000001, 0x387FC000, 0x38800000, 0x00800000, 0x00400000, 0x80018000, 0x3F808000, 0x3F818000
  .word 0x3F800001, 0x3F801000, 0x3F802000, 0x3FFFFFFF, 0x40490FDB, 0xC2F6E979, 0x00000001, 0x0001C000

  .bss
  .align 7
results:
  .space 1024 * 64

  sct_launch kernel, 0, 64, 32
  sct_expect_done 0, 0
