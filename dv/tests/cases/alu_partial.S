#include "sct.inc"

#ifndef PARTIAL_CTAS
#define PARTIAL_CTAS 8
#endif

// Every warp has only lanes 0 to 15 launched: one CTA of 16 threads per warp slot. The ALU
// accepts one beat a cycle whatever the launch mask, so the integer loop below keeps it as busy
// as alu_int does with full warps. From the moment every warp has reached perf_start until the
// first warp reaches perf_end, the model's count of ALU beats in each partition must be at
// least 80% of the cycles, the bound of div_alu. A result that kept the old row in the lanes
// that were not launched would need a read before its write, and the output register would
// then free only every third cycle.
.macro sct_perf_alu start, end, permille
  sct_cfg 16, \start, \end, \permille
.endm

  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_CTA
  sct.id a1, SCT_ID_TID
  la s0, results
  slli t0, a0, 4
  add t0, t0, a1
  slli t0, t0, 5
  add s0, s0, t0
  addi a2, a1, 1000
  ori a3, a0, 7
  li a4, -77777
  xor a5, a1, a4
  add a5, a5, a0
perf_start:
  li s1, 16
1:
  add x1, a2, a3
  sub x2, a4, a5
  xor x3, a2, a5
  mul x4, a3, a5
  slli t0, a2, 3
  or t1, a4, a3
  sltu t2, a5, a2
  addi a2, a2, 13
  addi s1, s1, -1
  bnez s1, 1b
perf_end:
  sw x1, 0(s0)
  sw x2, 4(s0)
  sw x3, 8(s0)
  sw x4, 12(s0)
  sw t0, 16(s0)
  sw t1, 20(s0)
  sw t2, 24(s0)
  exit

  .bss
  .align 7
results:
  .space 32 * 16 * PARTIAL_CTAS

  .irp cta, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  .if \cta < PARTIAL_CTAS
  sct_launch kernel, \cta, 16, 32
  sct_expect_done \cta, 0
  .endif
  .endr
  sct_perf_alu perf_start, perf_end, 800
