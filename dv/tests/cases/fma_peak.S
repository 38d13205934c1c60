#include "sct.inc"

// Dependency-free FMAs from every resident warp; the FMA pipe must be busy 95% of the cycles
// between the first and the last warp's loop.
#ifndef FMA_THREADS
#define FMA_THREADS 256
#endif
#ifndef FMA_LOOPS
#define FMA_LOOPS 40
#endif
// FMA_SAME_SOURCE names one register as both multiplicands.
#ifdef FMA_SAME_SOURCE
#define FMA_B f1
#else
#define FMA_B f2
#endif

  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  fcvt.s.w f1, a0
  li t0, 0x3F800000
  fmv.w.x f2, t0
  .irp n, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  fadd.s f\n, f1, f2
  .endr
  li t1, FMA_LOOPS
  .globl perf_start
perf_start:
  .rept 2
  .irp n, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  fmadd.s f\n, f1, FMA_B, f\n
  .endr
  .endr
  addi t1, t1, -1
  bnez t1, perf_start
  .globl perf_end
perf_end:
  la s0, results
  slli t0, a0, 2
  add s0, s0, t0
  fsw f15, 0(s0)
  exit

  .bss
  .align 7
results:
  .space 4 * FMA_THREADS

  sct_launch kernel, 0, FMA_THREADS, 32
  sct_expect_done 0, 0
  sct_perf_fma perf_start, perf_end, 950
