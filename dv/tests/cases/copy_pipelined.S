#include "sct.inc"

// Coalesced copy of COPY_BYTES by each of COPY_CTAS CTAs (1 MB by one CTA unless the including
// kernel sets them) with six loads in flight per warp, one for each entry of the warp's
// scoreboard. The six registers rotate: each is stored and then loaded with the line six
// ahead, so a store waits only for the oldest load. The lines left over after the whole rounds
// are moved by the first registers of the rotation in the tail.
#ifndef COPY_CTAS
#define COPY_CTAS 1
#endif
#ifndef COPY_BYTES
#define COPY_BYTES 1048576
#endif
#define COPY_THREADS 256
#define STEP (COPY_THREADS * 4)
#define LINES (COPY_BYTES / STEP)
#define DEPTH 6
#define TAIL ((LINES - DEPTH) % DEPTH)
#define ROUNDS ((LINES - DEPTH - TAIL) / DEPTH)

  .macro move_line data, store_base, store_offset, load_base, load_offset
  sw \data, \store_offset(\store_base)
  lw \data, \load_offset(\load_base)
  .endm

  .macro tail_line index, data, store_base, offset, load_base
  .if TAIL > \index
  move_line \data, \store_base, \offset, \load_base, \offset
  .else
  sw \data, \offset(\store_base)
  .endif
  .endm

  .macro tail_store index, data, base, offset
  .if TAIL > \index
  sw \data, \offset(\base)
  .endif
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

  // Tail loads and the drain
  tail_line 0, a1, t0, -2 * STEP, s0
  tail_line 1, a2, t0, -1 * STEP, s0
  tail_line 2, a3, t0, 0, s0
  tail_line 3, a4, t2, -2 * STEP, s1
  tail_line 4, ra, t2, -1 * STEP, s1
  sw sp, 0(t2)
  add t0, t0, a5
  add t2, t2, a5
  tail_store 0, a1, t0, -2 * STEP
  tail_store 1, a2, t0, -1 * STEP
  tail_store 2, a3, t0, 0
  tail_store 3, a4, t2, -2 * STEP
  tail_store 4, ra, t2, -1 * STEP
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
