#include "sct.inc"

// Coalesced copy of COPY_BYTES by each of COPY_CTAS CTAs, 1 MB by one CTA unless the including
// kernel sets them. Each warp keeps two batches of four lines in flight: the loads of the next
// batch are issued before the stores of the current one wait for their data.
#ifndef COPY_CTAS
#define COPY_CTAS 1
#endif
#ifndef COPY_BYTES
#define COPY_BYTES 1048576
#endif
#define COPY_THREADS 256
#define STEP (COPY_THREADS * 4)

  .macro load_batch base, r0, r1, r2, r3
  lw \r0, -2 * STEP(\base)
  lw \r1, -1 * STEP(\base)
  lw \r2, 0(\base)
  lw \r3, STEP(\base)
  .endm

  .macro store_batch base, r0, r1, r2, r3
  sw \r0, -2 * STEP(\base)
  sw \r1, -1 * STEP(\base)
  sw \r2, 0(\base)
  sw \r3, STEP(\base)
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
  la s0, source + 2 * STEP
  add s0, s0, a0
  li a5, 4 * STEP
  add s1, s0, a5
  la t0, destination + 2 * STEP
  add t0, t0, a0
  add t2, t0, a5
  slli a5, a5, 1
  li t1, COPY_BYTES / (8 * STEP) - 1
  load_batch s0, a1, a2, a3, a4
  load_batch s1, ra, sp, gp, tp
1:
  store_batch t0, a1, a2, a3, a4
  add s0, s0, a5
  load_batch s0, a1, a2, a3, a4
  store_batch t2, ra, sp, gp, tp
  add s1, s1, a5
  load_batch s1, ra, sp, gp, tp
  add t0, t0, a5
  add t2, t2, a5
  addi t1, t1, -1
  bnez t1, 1b
  store_batch t0, a1, a2, a3, a4
  store_batch t2, ra, sp, gp, tp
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
