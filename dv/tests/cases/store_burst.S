#include "sct.inc"

#ifndef WARPS
#define WARPS 4
#endif
#define CTAS 2

// Two CTAs store back to back with every warp: words, halves and bytes to eight lines of the
// warp's own, four stores to one word of one line, stores that cross a line, stores under a
// divergent mask, and three stores per warp that each touch 32 lines shared by every warp of the
// CTA. Each thread loads its own last word at once, then every warp fences and meets the others
// at the barrier, and each thread loads a neighbour warp's lines and its share of the shared
// lines, so every stored byte is loaded once and compared with the model.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_CTA
  sct.id a2, SCT_ID_LANE

  // values
  li t0, 0x9E3779B1
  addi t2, a0, 1
  slli a3, a1, 12
  add t2, t2, a3
  mul a3, t2, t0
  mul a4, a3, t0
  mul a5, a4, t0
  mul x1, a5, t0
  mul x2, x1, t0

  // own lines and crossing lines
  sct.id t2, SCT_ID_WARP
  li t0, WARPS
  mul t0, a1, t0
  add t0, t0, t2
  la s0, own
  slli a0, t0, 10
  add s0, s0, a0
  slli a0, a2, 2
  add s0, s0, a0
  la s1, cross
  slli t0, t0, 8
  add s1, s1, t0
  add t1, s1, a0
  slli a0, a2, 1
  add s1, s1, a0

  // lines shared by the CTA
  la x3, shared
  slli a0, a1, 12
  add x3, x3, a0
  slli a0, a2, 7
  add x3, x3, a0
  slli a0, t2, 2
  add a0, x3, a0
  slli t0, t2, 1
  add x4, x3, t0
  add x3, x3, t2

  // DIFFERENT LINES
  sw a3, 0(s0)
  sh a4, 130(s0)
  sb a5, 257(s0)
  sw x1, 384(s0)
  sb x2, 515(s0)
  sh a3, 640(s0)

  // ONE WORD OF ONE LINE
  sw a4, 768(s0)
  sb a5, 768(s0)
  sh x1, 770(s0)
  sb x2, 769(s0)

  // ACROSS A LINE
  sw a5, 64(t1)
  sb x1, 1(s1)
  sh x2, 192(s1)

  // DIVERGENT MASKS
  andi t0, a2, 1
  bnez t0, 1f
  sw a3, 896(s0)
  sh a4, 898(s0)
  j 2f
1:
  sb a5, 899(s0)
  sw x1, 896(s0)
2:

  // LINES SHARED BY THE WARPS
  sb a3, 0(x3)
  sh a4, 32(x4)
  sw a5, 64(a0)

  // own stores read back by the same thread
  lw t2, 768(s0)
  lw a5, 896(s0)
  add a5, a5, t2

  fence
  bar.sync

  // NEIGHBOUR WARP'S LINES
  sct.id t0, SCT_ID_WARP
  addi t2, t0, 1
  li a3, WARPS
  remu t2, t2, a3
  sub t2, t2, t0
  slli a3, t2, 10
  add s0, s0, a3
  slli a3, t2, 8
  add t1, t1, a3
  li a4, 0
  .set offset, 0
  .rept 8
  lw a3, offset(s0)
  xor a4, a4, a3
  slli t2, a4, 5
  srli a4, a4, 27
  or a4, a4, t2
  .set offset, offset + 128
  .endr
  lw a3, 0(t1)
  add a4, a4, a3
  lw a3, 128(t1)
  add a4, a4, a3

  // SHARE OF THE CTA'S LINES
  sct.id a0, SCT_ID_TID
  sct.id t0, SCT_ID_CTA
  la x3, shared
  slli t0, t0, 12
  add x3, x3, t0
  li x4, 4096
  add x4, x4, x3
  slli t2, a0, 2
  add x3, x3, t2
  li t0, WARPS * 128
3:
  lw a3, 0(x3)
  xor a4, a4, a3
  addi a4, a4, 7
  add x3, x3, t0
  bltu x3, x4, 3b

  sct.id t0, SCT_ID_CTA
  la s1, results
  slli t0, t0, 12
  add s1, s1, t0
  slli t2, a0, 3
  add s1, s1, t2
  sw a4, 0(s1)
  sw a5, 4(s1)
  exit

  .data
  .align 7
own:
  .space CTAS * WARPS * 1024
cross:
  .space CTAS * WARPS * 256
shared:
  .space CTAS * 4096
results:
  .space CTAS * 4096

  sct_fill own, CTAS * WARPS * 1024, 811
  sct_fill cross, CTAS * WARPS * 256, 812
  sct_fill shared, CTAS * 4096, 813
  sct_launch kernel, 0, WARPS * 32, 32
  sct_launch kernel, 1, WARPS * 32, 32
  sct_expect_done 0, 0
  sct_expect_done 1, 0
  sct_expect_apb 0x128, 1
  sct_expect_apb 0x15C, 1
