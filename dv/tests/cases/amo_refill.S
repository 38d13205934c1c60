#include "sct.inc"

// Warp 0 misses on a line while warp 1 runs atomics on words of the same line; after a FENCE
// both read the line again and must see every atomic.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_LANE
  sct.id a2, SCT_ID_WARP
  la s0, line
  slli t0, a1, 2
  add s0, s0, t0
  bnez a2, 1f
  lw a3, 0(s0)
  j 2f
1:
  amoadd.w a3, a0, (s0)
2:
  bar.sync
  fence
  lw a4, 0(s0)
  la s1, results
  slli t0, a0, 2
  add s1, s1, t0
  sw a4, 0(s1)
  exit

  .data
  .align 7
line:
  .set n, 0
  .rept 32
  .word 7 * n
  .set n, n + 1
  .endr

  .bss
  .align 7
results:
  .space 256

  sct_racy line, line + 128
  sct_launch kernel, 0, 64, 32
  sct_expect_done 0, 0
  sct_expect_word line + 4, 7 + 33
