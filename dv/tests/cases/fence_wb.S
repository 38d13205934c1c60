#include "sct.inc"

// Warps 0 and 1 run FENCE 48 times each, with nothing of their own outstanding, so each FENCE
// completes a few cycles after it issues. Warps 2 to 7 load shared and global words without
// pause for longer than that, so the LSU's writeback port is taken by one of their loads in most
// cycles, and many FENCEs complete in a cycle in which a load is written back. Every FENCE must
// still retire exactly once.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_LANE
  sct.id a2, SCT_ID_WARP
  slli t0, a0, 2
  sts.w a0, 0(t0)
  la s0, line
  slli t1, a1, 2
  add s0, s0, t1
  bar.sync
  li t1, 2
  bgeu a2, t1, 2f

  // WARPS 0 AND 1: FENCES
  li a4, 48
  li a5, 0
1:
  fence
  addi a5, a5, 1
  addi a4, a4, -1
  bnez a4, 1b
  j 4f

  // OTHER WARPS: LOADS
2:
  li a4, 40
  li a5, 0
  li t2, 1020
  xor t2, t2, t0
3:
  lds.w a3, 0(t2)
  lw t1, 0(s0)
  lds.w s1, 0(t0)
  lw ra, 0(s0)
  add a5, a5, a3
  add a5, a5, t1
  add a5, a5, s1
  add a5, a5, ra
  addi a4, a4, -1
  bnez a4, 3b

4:
  la s1, results
  add s1, s1, t0
  sw a5, 0(s1)
  exit

  .bss
  .align 7
line:
  .space 128
results:
  .space 1024

  sct_fill line, 128, 71
  sct_launch kernel, 0, 256, 32, 1024
  sct_expect_done 0, 0
