#include "sct.inc"

// Misaligned load, store, atomic and jump target in some lanes, one CTA each.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_LANE
  sct.id a1, SCT_ID_CTA
  la s0, buffer
  slli t0, a1, 7
  add s0, s0, t0
  slli t0, a0, 2
  add s0, s0, t0
  // lanes 3 and 9 get an odd offset
  li t1, 3
  beq a0, t1, 1f
  li t1, 9
  beq a0, t1, 1f
  j 2f
1:
  addi s0, s0, 2
2:
  li t0, 1
  beq a1, t0, do_store
  li t0, 2
  beq a1, t0, do_atomic
  li t0, 3
  beq a1, t0, do_jump
  lw t1, 0(s0)
  exit
do_store:
  sw a0, 0(s0)
  exit
do_atomic:
  amoadd.w t1, a0, (s0)
  exit
do_jump:
  la t0, target
  sub t1, s0, t0
  andi t1, t1, 2
  add t0, t0, t1
  jalr x0, t0, 0
  .align 3
target:
  nop
  exit

  .data
  .align 7
buffer:
  .space 4 * 128

  .irp c, 0, 1, 2, 3
  sct_launch kernel, \c, 32, 32
  .endr
  sct_expect_done 0, 1, 5
  sct_expect_done 1, 1, 6
  sct_expect_done 2, 1, 6
  sct_expect_done 3, 1, 3
