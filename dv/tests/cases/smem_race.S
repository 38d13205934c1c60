#include "sct.inc"

// Every warp of the CTA adds to, stores to, loads from and takes the maximum of three shared
// words in a loop, with no barrier between warps, so each atomic's old value and each load depend
// on the order in which shared memory takes the instructions of different warps. Thread 0 writes
// the final words to global memory.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_WARP
  sct.id a2, SCT_ID_LANE
  li s1, 128
  bnez a0, 1f
  sts.w x0, 0(x0)
  sts.w x0, 4(x0)
  sts.w x0, 128(x0)
1:
  bar.sync
  addi t1, a2, 1
  li t2, 0
  li t0, 12
race:
  amos.add a3, t1, x0
  sts.w a1, 4(x0)
  lds.w a4, 4(x0)
  amos.max a5, a0, s1
  xor t2, t2, a3
  xor t2, t2, a4
  xor t2, t2, a5
  addi t0, t0, -1
  bnez t0, race
  la s0, results
  slli t1, a0, 2
  add s0, s0, t1
  sw t2, 16(s0)
  bar.sync
  bnez a0, 2f
  la s0, results
  lds.w a3, 0(x0)
  lds.w a4, 4(x0)
  lds.w a5, 128(x0)
  sw a3, 0(s0)
  sw a4, 4(s0)
  sw a5, 8(s0)
2:
  exit

  .bss
  .align 7
results:
  .space 16 + 4 * 1024

#ifdef RACE_LARGE
  sct_launch kernel, 0, 1024, 32, 256
#else
  sct_launch kernel, 0, 256, 32, 256
#endif
  sct_expect_done 0, 0
