#include "sct.inc"

// Warp 0 stores two clean lines, then a store with lanes 3 and 9 misaligned and the other lanes
// in a clean line, then another clean store. The CTA reports cause 6 on lanes 3 and 9.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_LANE
  la s0, target
  slli t0, a0, 2
  add s0, s0, t0
  sw a0, 0(s0)
  sw a0, 128(s0)
  addi s1, s0, 256
  // lanes 3 and 9 one halfword further, without a branch
  addi t1, a0, -3
  seqz t1, t1
  addi t2, a0, -9
  seqz t2, t2
  or t1, t1, t2
  slli t1, t1, 1
  add s1, s1, t1
  sw a0, 0(s1)
  sw a0, 384(s0)
  exit

  // The last store writes each lane's index, which its line already holds, because stores after
  // a warp's trap must leave memory as the model has it.
  .data
  .align 7
target:
  .space 384
  .set n, 0
  .rept 32
  .word n
  .set n, n + 1
  .endr

  sct_launch kernel, 0, 32, 32
  sct_expect_done 0, 1, 6
