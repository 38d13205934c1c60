#include "sct.inc"

#ifndef DIV_THREADS
#define DIV_THREADS 256
#endif

// Warp 0 runs independent divides in a loop while every other warp runs independent integer
// work. The integer warps alone can keep the ALU accepting a beat nearly every cycle. A divide
// that held the ALU input while the one before it iterates would idle the ALU for most of
// each divide, and warp 0 always has another divide ready. So from the moment every warp has
// reached perf_start until the first integer warp reaches perf_end, the model's count of ALU
// beats in each partition must be at least 80% of the cycles. The divide loop is longer than
// the integer loop, so the divides span the whole window. With DIV_NONE defined, warp 0 runs
// the integer loop too, which shows that the bound can be met.
.macro sct_perf_alu start, end, permille
  sct_cfg 16, \start, \end, \permille
.endm

  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_WARP
  sct.id a1, SCT_ID_TID
  la s0, results
  slli t0, a1, 5
  add s0, s0, t0
  addi a2, a1, 1000
  ori a3, a1, 7
  li a4, -77777
  xor a5, a1, a4
perf_start:
#ifdef DIV_NONE
  j int_work
#else
  bnez a0, int_work
#endif

  // DIVIDE LOOP
  // Thread 0 divides by zero in the remu.
  li s1, 24
1:
  div x1, a4, a3
  divu x2, a2, a3
  rem x3, a5, a3
  remu x4, a5, a1
  addi a2, a2, 13
  addi s1, s1, -1
  bnez s1, 1b
  sw x1, 0(s0)
  sw x2, 4(s0)
  sw x3, 8(s0)
  sw x4, 12(s0)
  exit

  // INTEGER LOOP
int_work:
  li s1, 16
2:
  add x1, a2, a3
  sub x2, a4, a5
  xor x3, a2, a5
  mul x4, a3, a5
  slli t0, a2, 3
  or t1, a4, a3
  sltu t2, a5, a2
  addi a2, a2, 13
  addi s1, s1, -1
  bnez s1, 2b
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
  .space 32 * DIV_THREADS

  sct_launch kernel, 3, DIV_THREADS, 32
  sct_expect_done 3, 0
  sct_perf_alu perf_start, perf_end, 800
