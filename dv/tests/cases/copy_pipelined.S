#include "sct.inc"

// Coalesced copy of 128 KB per CTA with six loads in flight per warp, one for each entry of the
// warp's scoreboard. The six registers rotate: each is stored and then loaded with the line six
// ahead, so a store waits only for the oldest load.
#ifndef COPY_CTAS
#define COPY_CTAS 1
#endif
#define COPY_THREADS 256
#define COPY_BYTES 131072
#define STEP (COPY_THREADS * 4)
#define LINES (COPY_BYTES / STEP)
#define DEPTH 6
#define ROUNDS ((LINES - DEPTH - 2) / DEPTH)

  .if LINES - DEPTH - 2 - ROUNDS * DEPTH
  .error "the loop and its two-line tail must cover every line"
  .endif

  .macro move_line data, store_base, store_offset, load_base, load_offset
  sw \data, \store_offset(\store_base)
  lw \data, \load_offset(\load_base)
  .endm

  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  slli a0, a0, 2
  sct.id t0, SCT_ID_CTA
  li t1, COPY_BYTES
  mul t0, t0, t1
  add a0, a0, t0

  // Bases three lines apart
  la s0, source + 2 * STEP
  add s0, s0, a0
  li a5, 3 * STEP
  add s1, s0, a5
  la t0, destination + 2 * STEP
  add t0, t0, a0
  add t2, t0, a5
  slli a5, a5, 1

  // First six loads
  lw a1, -2 * STEP(s0)
  lw a2, -1 * STEP(s0)
  lw a3, 0(s0)
  lw a4, -2 * STEP(s1)
  lw ra, -1 * STEP(s1)
  lw sp, 0(s1)
  add s0, s0, a5
  add s1, s1, a5
  li t1, ROUNDS * DEPTH * STEP
  add t1, t1, s0

  // Rotation
1:
  move_line a1, t0, -2 * STEP, s0, -2 * STEP
  move_line a2, t0, -1 * STEP, s0, -1 * STEP
  move_line a3, t0, 0, s0, 0
  move_line a4, t2, -2 * STEP, s1, -2 * STEP
  move_line ra, t2, -1 * STEP, s1, -1 * STEP
  move_line sp, t2, 0, s1, 0
  add s0, s0, a5
  add s1, s1, a5
  add t0, t0, a5
  add t2, t2, a5
  bne s0, t1, 1b

  // Last two loads and the drain
  move_line a1, t0, -2 * STEP, s0, -2 * STEP
  move_line a2, t0, -1 * STEP, s0, -1 * STEP
  sw a3, 0(t0)
  sw a4, -2 * STEP(t2)
  sw ra, -1 * STEP(t2)
  sw sp, 0(t2)
  add t0, t0, a5
  sw a1, -2 * STEP(t0)
  sw a2, -1 * STEP(t0)
  exit

  .bss
  .align 7
source:
  .space COPY_BYTES * COPY_CTAS
destination:
  .space COPY_BYTES * COPY_CTAS

  sct_fill source, COPY_BYTES * COPY_CTAS, 17
  .set cta, 0
  .rept COPY_CTAS
  sct_launch kernel, cta, COPY_THREADS, 32
  sct_expect_done cta, 0
  .set cta, cta + 1
  .endr
  sct_perf_copy 900
