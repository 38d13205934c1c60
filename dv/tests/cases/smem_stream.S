#include "sct.inc"

#ifndef STREAM_THREADS
#define STREAM_THREADS 256
#endif

// Every warp first writes four rows of 32 words of its own, then streams shared loads and word
// stores over them, lane i on word i of a row, so no instruction has a bank conflict and each
// takes one round of shared memory.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_WARP
  sct.id a2, SCT_ID_LANE
  slli s0, a1, 9
  slli t1, a2, 2
  add s0, s0, t1
  sts.w a0, 0(s0)
  sts.w a1, 128(s0)
  sts.w a2, 256(s0)
  sts.w a0, 384(s0)
  li t0, 48
stream:
  lds.w a3, 0(s0)
  lds.w a4, 128(s0)
  sts.w a0, 256(s0)
  lds.w a5, 384(s0)
  sts.w t0, 0(s0)
  lds.w t2, 256(s0)
  sts.w t0, 128(s0)
  sts.w a2, 384(s0)
  addi t0, t0, -1
  bnez t0, stream
stream_end:
  add a3, a3, a4
  add a3, a3, a5
  add a3, a3, t2
  la s1, results
  slli t1, a0, 2
  add s1, s1, t1
  sw a3, 0(s1)
  exit

  .bss
  .align 7
results:
  .space 4 * STREAM_THREADS

  sct_launch kernel, 0, STREAM_THREADS, 32, STREAM_THREADS * 16
  sct_expect_done 0, 0
  sct_perf_smem stream, stream_end
