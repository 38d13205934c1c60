#include "sct.inc"
#include "mma.inc"

// GEMM on 8 x 8 tiles in FP16 and BF16 at once. Each CTA of four warps computes a block of
// 2 x 2 output tiles. For every step along K its warps copy two tiles of A and two of B from
// global memory into shared memory, one line each, meet at the barrier, and each warp reads the
// A tile of its row and the B tile of its column and accumulates both halves of its output.
// A is stored tile by tile along K for each tile row, B tile by tile along K for each tile
// column, so a warp's source line moves by 128 bytes a step.
#ifndef GEMM_COL_SHIFT
#define GEMM_COL_SHIFT 1  // CTAs per block row, as a power of two
#endif
#ifndef GEMM_ROW_BLOCKS
#define GEMM_ROW_BLOCKS 1
#endif
#define GEMM_COL_BLOCKS (1 << GEMM_COL_SHIFT)
#define GEMM_CTAS (GEMM_ROW_BLOCKS * GEMM_COL_BLOCKS)
#define TILES_M (2 * GEMM_ROW_BLOCKS)
#define TILES_N (2 * GEMM_COL_BLOCKS)
#define TILES_N_SHIFT (GEMM_COL_SHIFT + 1)
#define TILES_K 8
#define STAGE_BF16 512  // offset of the BF16 lines in shared memory

  .section .text.kernel
  .globl kernel
kernel:
  sct.id t0, SCT_ID_LANE
  slli t0, t0, 2
  sct.id t1, SCT_ID_WARP
  sct.id t2, SCT_ID_CTA

  // SHARED SLOTS
  // Slots 0 and 1 hold the A tiles of the block's two tile rows, 2 and 3 the B tiles of its two
  // tile columns. Warp w stores slot w and reads slots w/2 and 2 + (w mod 2).
  slli a0, t1, 7
  add a0, a0, t0
  srli a4, t1, 1
  slli a1, a4, 7
  add a1, a1, t0
  andi a5, t1, 1
  addi a2, a5, 2
  slli a2, a2, 7
  add a2, a2, t0

  // SOURCE LINE
  bnez a4, 1f
  srli a3, t2, GEMM_COL_SHIFT
  la s0, a_fp16
  la s1, a_bf16
  j 2f
1:
  andi a3, t2, GEMM_COL_BLOCKS - 1
  la s0, b_fp16
  la s1, b_bf16
2:
  slli a3, a3, 1
  add a3, a3, a5
  li a4, TILES_K * 128
  mul a3, a3, a4
  add a3, a3, t0
  add s0, s0, a3
  add s1, s1, a3

  fmv.w.x f3, x0
  fmv.w.x f4, x0
  fmv.w.x f5, x0
  fmv.w.x f6, x0
  li a3, TILES_K

  // K LOOP
  .globl gemm_loop
gemm_loop:
  lw t1, 0(s0)
  lw t2, 0(s1)
  sts.w t1, 0(a0)
  sts.w t2, STAGE_BF16(a0)
  bar.sync
  lds.w t1, 0(a1)
  lds.w t2, 0(a2)
  lds.w a4, STAGE_BF16(a1)
  lds.w a5, STAGE_BF16(a2)
  fmv.w.x f1, t1
  fmv.w.x f2, t2
  fmv.w.x f7, a4
  fmv.w.x f8, a5
  fmma.lo.h2 f3, f1, f2, 0
  fmma.hi.h2 f4, f1, f2, 0
  fmma.lo.bf2 f5, f7, f8, 0
  fmma.hi.bf2 f6, f7, f8, 0
  bar.sync
  addi s0, s0, 128
  addi s1, s1, 128
  addi a3, a3, -1
  bnez a3, gemm_loop
  .globl gemm_end
gemm_end:

  // OUTPUT TILE
  // Tile (2 x block row + w/2, 2 x block column + w mod 2), its two halves in 256 bytes.
  sct.id t1, SCT_ID_WARP
  sct.id t2, SCT_ID_CTA
  srli a4, t2, GEMM_COL_SHIFT
  slli a4, a4, 1
  srli a5, t1, 1
  add a4, a4, a5
  andi a5, t2, GEMM_COL_BLOCKS - 1
  slli a5, a5, 1
  andi t1, t1, 1
  add a5, a5, t1
  slli a4, a4, TILES_N_SHIFT
  add a4, a4, a5
  slli a4, a4, 8
  add a4, a4, t0
  la s0, d_fp16
  add s0, s0, a4
  fsw f3, 0(s0)
  fsw f4, 128(s0)
  la s1, d_bf16
  add s1, s1, a4
  fsw f5, 0(s1)
  fsw f6, 128(s1)
  exit

  // TILES
  // FP16 elements lie in [0.5, 2) and BF16 elements in [0.5, 1], with mixed signs.
  .data
  .align 7
a_fp16:
  .set index, 0
  .rept TILES_M * TILES_K * 64
  .hword 0x3800 | ((index * 37) & 0x7FF) | (((index * 5) & 4) << 13)
  .set index, index + 1
  .endr
b_fp16:
  .rept TILES_N * TILES_K * 64
  .hword 0x3800 | ((index * 53) & 0x7FF) | (((index * 3) & 8) << 12)
  .set index, index + 1
  .endr
a_bf16:
  .rept TILES_M * TILES_K * 64
  .hword 0x3F00 | ((index * 29) & 0x7F) | (((index * 7) & 2) << 14)
  .set index, index + 1
  .endr
b_bf16:
  .rept TILES_N * TILES_K * 64
  .hword 0x3F00 | ((index * 41) & 0x7F) | (((index * 9) & 16) << 11)
  .set index, index + 1
  .endr

  .bss
  .align 7
d_fp16:
  .space TILES_M * TILES_N * 256
d_bf16:
  .space TILES_M * TILES_N * 256

  .set cta, 0
  .rept GEMM_CTAS
  sct_launch kernel, cta, 128, 32, 1024
  .set cta, cta + 1
  .endr
  .set cta, 0
  .rept GEMM_CTAS
  sct_expect_done cta, 0
  .set cta, cta + 1
  .endr
  sct_perf_mma gemm_loop, gemm_end, 0
