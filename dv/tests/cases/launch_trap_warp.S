#include "sct.inc"

#ifndef THREADS
#define THREADS 256
#define TRAP_WARPS 1, 2, 3, 4, 5, 6, 7
#endif

// Every CTA takes all warp slots, and each warp loads the shared byte at its own warp index.
// A CTA declared with T shared bytes puts that byte out of range for warps T and above, so warp
// T traps first and the last warp launched traps at once when T is the last warp. The sweep
// over T moves the abort over the last launch cycles. CTA 1 warms the instruction cache without
// a trap, and CTA 39 completes on the slots the others freed.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id x5, SCT_ID_WARP
  lds.b x0, 0(x5)
  sct.id x7, SCT_ID_TID
  sct.id x8, SCT_ID_CTA
  li x9, THREADS * 4
  mul x9, x8, x9
  la x10, results
  add x10, x10, x9
  slli x9, x7, 2
  add x10, x10, x9
  slli x9, x8, 16
  or x9, x9, x7
  sw x9, 0(x10)
  exit

  .bss
  .align 7
results:
  .space THREADS * 4 * 40

  sct_launch kernel, 1, THREADS, 32, 1024
  .irp t, TRAP_WARPS
  sct_launch kernel, 1 + \t, THREADS, 32, \t
  .endr
  sct_launch kernel, 39, THREADS, 32, 1024
  sct_expect_done 1, 0
  .irp t, TRAP_WARPS
  sct_expect_done 1 + \t, 1, 10
  .endr
  sct_expect_done 39, 0
  sct_expect_word results + THREADS * 4 * 39 + 4 * (THREADS - 1), (39 << 16) | (THREADS - 1)
