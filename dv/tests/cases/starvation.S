#include "sct.inc"

// Seven old warps spin on a flag that only the youngest warp sets after some work; greedy issue
// must not starve the youngest warp.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a2, SCT_ID_WARP
  la s0, flag
  li t0, 7
  beq a2, t0, 2f
1:
  lw t1, 0(s0)
  beqz t1, 1b
  exit
2:
  li t1, 400
3:
  addi t1, t1, -1
  bnez t1, 3b
  li t1, 1
  sw t1, 0(s0)
  exit

  .data
  .align 7
flag:
  .word 0

  sct_racy flag, flag + 4
  sct_launch kernel, 0, 256, 32
  sct_expect_done 0, 0
