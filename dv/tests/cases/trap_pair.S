#include "sct.inc"

// Warps 5 and 2 load line 1 of a block with lanes 0 to 30 and one byte past word 31 with lane
// 31, in that order, so both loads wait on one refill and trap with cause 5 when it returns,
// within a cycle of each other. The report must carry the one that retired first, or warp 2 if
// both retired in one cycle. The other warps run ALU loops until the abort. With SPLIT, both warps
// first cache line 0, and lanes 0 to 15 of the trapping loads read it while lanes 16 to 30 wait
// for line 1, so each load writes back twice.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a1, SCT_ID_WARP
  sct.id a2, SCT_ID_LANE
  la s0, block
  slli t1, a2, 2
  add s0, s0, t1
  li t0, 5
  beq a1, t0, second
  li t0, 2
  beq a1, t0, first

  // OTHER WARPS
  li t0, 400
1:
  addi a3, a3, 1
  addi a4, a4, 3
  addi t0, t0, -1
  bnez t0, 1b
  exit

  // WARP 2 ISSUES AFTER WARP 5
first:
  li t0, 6
2:
  addi t0, t0, -1
  bnez t0, 2b
second:
#ifdef SPLIT
  lw a4, 0(s0)
  add a4, a4, a4
  srli t1, a2, 4
  slli t1, t1, 6
  add s0, s0, t1
  addi t0, a2, 1
  srli t0, t0, 5
  add s0, s0, t0
  lw a5, 0(s0)
#else
  addi t0, a2, 1
  srli t0, t0, 5
  add s0, s0, t0
  lw a5, 128(s0)
#endif
  add a5, a5, a5
  exit

  .data
  .align 7
block:
  .set n, 0
  .rept 64
  .word 0x29000000 + n
  .set n, n + 1
  .endr

  sct_launch kernel, 0, 256, 32
  sct_expect_done 0, 1, 5
