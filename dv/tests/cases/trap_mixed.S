#include "sct.inc"

// Lanes of one instruction with two causes: CTA 0 loads from an errored line with lane 5
// misaligned, CTA 1 stores into an SLVERR line with lane 5 misaligned, CTA 2 adds atomically to
// an errored word with lane 5 misaligned. Every report carries the misaligned lane only. CTA 3
// loads with every lane misaligned.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_LANE
  sct.id a1, SCT_ID_CTA
  la s0, target
  slli t0, a1, 7
  add s0, s0, t0
  slli t0, a0, 2
  add s0, s0, t0
  li t1, 5
  bne a0, t1, 1f
  addi s0, s0, 2
1:
  li t0, 1
  beq a1, t0, do_store
  li t0, 2
  beq a1, t0, do_atomic
  li t0, 3
  beq a1, t0, do_all
  lw t1, 0(s0)
  add t1, t1, t1
  exit
do_store:
  sw a0, 0(s0)
  exit
do_atomic:
  la s0, target + 256
  bne a0, t1, 2f
  addi s0, s0, 2
2:
  amoadd.w t1, a0, (s0)
  add t1, t1, t1
  exit
do_all:
  addi s0, s0, 1
  lw t1, 0(s0)
  exit

  .data
  .align 7
target:
  .space 512

  sct_rderr target, target + 128, 2
  sct_wrerr target + 128, target + 256, 2
  sct_atomerr target + 256, target + 260
  .irp c, 0, 1, 2, 3
  sct_launch kernel, \c, 32, 32
  .endr
  sct_expect_done 0, 1, 5
  sct_expect_done 1, 1, 6
  sct_expect_done 2, 1, 6
  sct_expect_done 3, 1, 5
