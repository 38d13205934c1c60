#include "sct.inc"
#include "mma.inc"

// Groups that are not a whole warp of 32 threads, registers out of range and the encodings
// around the matrix instructions, one CTA each; the last CTA runs the legal edges and completes.
  .section .text.kernel

// even lanes of a diverged warp
  .globl kernel
  .globl case0
kernel:
case0:
  sct.id a0, SCT_ID_LANE
  andi t0, a0, 1
  bnez t0, 1f
  fmma.lo.h2 f3, f1, f2, 0
1:
  exit

// lanes 0-30 after lane 31 has exited
  .globl case1
case1:
  sct.id a0, SCT_ID_LANE
  li t0, 31
  bne a0, t0, 1f
  exit
1:
  fmma.hi.bf2 f3, f1, f2, 0
  exit

// the second warp of a CTA of 48 threads holds 16
  .globl case2
case2:
  fmma.lo.bf2 f3, f1, f2, 0
  exit

// diverged inside a convergence barrier, both paths at the matrix instruction
  .globl case3
case3:
  sct.id a0, SCT_ID_LANE
  cb.add 0
  andi t0, a0, 2
  beqz t0, 1f
  fmma.hi.h2 f3, f1, f2, 0
1:
  cb.wait 0
  exit

// rd out of range (R = 8)
  .globl case4
case4:
  fmma.lo.h2 f4, f1, f2, 0
  exit

// rs1 out of range
  .globl case5
case5:
  fmma.lo.h2 f3, f7, f2, 0
  exit

// rs2 out of range
  .globl case6
case6:
  fmma.hi.bf2 f3, f1, f5, 0
  exit

// bits 31:28 0001
  .globl case7
case7:
  .insn r 0x7B, 0, 0x12, f3, f1, f2
  exit

// bits 31:28 1000, BF16, upper half
  .globl case8
case8:
  .insn r 0x7B, 0, 0x47, f3, f1, f2
  exit

// bits 31:28 1111
  .globl case9
case9:
  .insn r 0x7B, 0, 0x7E, f3, f1, f2
  exit

// static rm 101
  .globl case10
case10:
  fmma.lo.h2 f3, f1, f2, 5
  exit

// static rm 110
  .globl case11
case11:
  fmma.hi.bf2 f3, f1, f2, 6
  exit

// dynamic rm with frm 101
  .globl case12
case12:
  fsrmi 5
  fmma.lo.bf2 f3, f1, f2
  exit

// dynamic rm with frm 111
  .globl case13
case13:
  fsrmi 7
  fmma.hi.h2 f3, f1, f2
  exit

// an illegal encoding that also names a register out of range
  .globl case14
case14:
  .insn r 0x7B, 0, 0x12, f6, f1, f2
  exit

// static rm 110 with rd out of range
  .globl case15
case15:
  fmma.lo.h2 f5, f1, f2, 6
  exit

// LEGAL EDGES
  .globl legal
legal:
  fmma.lo.h2 f3, f1, f2, 4
  fmma.hi.h2 f3, f1, f2, 0
  fmma.lo.bf2 f3, f1, f2, 1
  fmma.hi.bf2 f0, f3, f3, 3
  fsrmi 4
  fmma.lo.h2 f3, f1, f2
  .insn r 0x7B, 0, 0x00, f1, f2, f3
  frcsr x2
  exit

  sct_launch case0, 0, 32, 24
  sct_expect_done 0, 1, 1
  sct_launch case1, 1, 32, 24
  sct_expect_done 1, 1, 1
  sct_launch case2, 2, 48, 8
  sct_expect_done 2, 1, 1
  sct_launch case3, 3, 32, 24
  sct_expect_done 3, 1, 1
  sct_launch case4, 4, 32, 8
  sct_expect_done 4, 1, 2
  sct_launch case5, 5, 32, 8
  sct_expect_done 5, 1, 2
  sct_launch case6, 6, 32, 8
  sct_expect_done 6, 1, 2
  sct_launch case7, 7, 32, 8
  sct_expect_done 7, 1, 1
  sct_launch case8, 8, 32, 8
  sct_expect_done 8, 1, 1
  sct_launch case9, 9, 32, 8
  sct_expect_done 9, 1, 1
  sct_launch case10, 10, 32, 8
  sct_expect_done 10, 1, 1
  sct_launch case11, 11, 32, 8
  sct_expect_done 11, 1, 1
  sct_launch case12, 12, 32, 8
  sct_expect_done 12, 1, 1
  sct_launch case13, 13, 32, 8
  sct_expect_done 13, 1, 1
  sct_launch case14, 14, 32, 8
  sct_expect_done 14, 1, 1
  sct_launch case15, 15, 32, 8
  sct_expect_done 15, 1, 1
  sct_launch legal, 16, 32, 8
  sct_expect_done 16, 0
