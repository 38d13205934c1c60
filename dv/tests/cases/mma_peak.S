#include "sct.inc"
#include "packed.inc"
#include "mma.inc"

// Dependency-free matrix instructions from every resident warp, FP16 and BF16 and both halves
// of A in turn; the matrix pipe must be busy 95% of the cycles between the first and the last
// warp's loop.
#ifndef MMA_THREADS
#define MMA_THREADS 256
#endif
#ifndef MMA_LOOPS
#define MMA_LOOPS 40
#endif

  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  fcvt.s.w f1, a0
  li t0, 0x3F800000
  fmv.w.x f2, t0
  fcvt.h2.s f1, f1, f2, 0
  li t0, 0x3C003F80
  fmv.w.x f2, t0
  .irp n, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  fmv.s f\n, f2
  .endr
  li t1, MMA_LOOPS
  .globl perf_start
perf_start:
  .irp n, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  fmma.lo.h2 f\n, f1, f2, 0
  .endr
  .irp n, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  fmma.hi.bf2 f\n, f1, f2, 0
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
  .space 4 * MMA_THREADS

  sct_launch kernel, 0, MMA_THREADS, 32
  sct_expect_done 0, 0
  sct_perf_mma perf_start, perf_end, 950
