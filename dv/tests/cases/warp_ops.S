#include "sct.inc"

// Votes, ballot and shuffles over the whole warp and over the odd lanes only.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_LANE
  la s0, results
  slli t0, a0, 6
  add s0, s0, t0
  andi a2, a1, 5
  li a3, 7

  .macro warp_ops base
  vote.all t0, a2
  sw t0, \base + 0(s0)
  vote.any t0, a2
  sw t0, \base + 4(s0)
  vote.uni t0, a3
  sw t0, \base + 8(s0)
  vote.uni t0, a1
  sw t0, \base + 12(s0)
  ballot t0, a2
  sw t0, \base + 16(s0)
  xori t1, a1, 31
  shfl.idx t0, a0, t1
  sw t0, \base + 20(s0)
  shfl.up t0, a0, a3
  sw t0, \base + 24(s0)
  shfl.down t0, a0, a3
  sw t0, \base + 28(s0)
  li t1, 5
  shfl.xor t0, a0, t1
  sw t0, \base + 32(s0)
  li t1, 40
  shfl.idx t0, a0, t1
  sw t0, \base + 36(s0)
  li t1, -1
  shfl.up t0, a0, t1
  sw t0, \base + 40(s0)
  .endm

  warp_ops 0
  andi t0, a1, 1
  beqz t0, 1f
  warp_ops 44
1:
  exit

  .bss
  .align 7
results:
  .space 64 * 48

  sct_launch kernel, 0, 48, 32
  sct_expect_done 0, 0
