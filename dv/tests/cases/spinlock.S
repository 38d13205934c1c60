#include "sct.inc"

// All 32 threads of one warp contend for one lock word; each enters the critical section exactly
// once. SPIN_VARIANT selects how the retry loop is closed (see below).
#ifndef SPIN_VARIANT
#define SPIN_VARIANT 0
#endif
#ifndef SPIN_THREADS
#define SPIN_THREADS 32
#endif
#ifndef SPIN_CRITICAL_LOOP
#define SPIN_CRITICAL_LOOP 100
#endif

  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  la s0, lock
  la s1, counter
  li t1, 1

#if SPIN_VARIANT == 3
  // critical section placed below the retry loop, with a loop inside longer than the yield limit
  j retry
critical:
  li a2, SPIN_CRITICAL_LOOP
2:
  addi a4, a4, 3
  addi a2, a2, -1
  bnez a2, 2b
  call enter
  exit
retry:
  amoswap.w.aq t0, t1, (s0)
  beqz t0, critical
  j retry
#else
retry:
  amoswap.w.aq t0, t1, (s0)
#if SPIN_VARIANT == 0
  // loop closed by bnez
  bnez t0, retry
#elif SPIN_VARIANT == 1
  // loop closed by j
  beqz t0, 1f
  j retry
1:
#else
  // divergent branch inside the loop
  andi a2, a0, 1
  beqz a2, 1f
  addi a4, a4, 1
1:
  bnez t0, retry
#endif
  call enter
  exit
#endif

enter:
  lw t2, 0(s1)
  addi t2, t2, 1
  sw t2, 0(s1)
  la a1, entered
  slli a2, a0, 2
  add a1, a1, a2
  lw a3, 0(a1)
  addi a3, a3, 1
  sw a3, 0(a1)
  andi a2, a0, 31
  li a3, 1
  sll a3, a3, a2
  la a1, lanes
  amoor.w x0, a3, (a1)
  // publish the counter before the lock is seen free
  fence
  amoswap.w.rl x0, x0, (s0)
  ret

  .data
  .align 7
lock:
  .word 0
  .align 7
counter:
  .word 0
lanes:
  .word 0
  .align 7
entered:
  .space 4 * SPIN_THREADS

#ifdef SPIN_YIELD_LIMIT
  sct_apb_write 0x004, (SPIN_YIELD_LIMIT<<16)|1
#endif
  sct_launch kernel, 0, SPIN_THREADS, 32
  sct_expect_done 0, 0
  sct_expect_word counter, SPIN_THREADS
  sct_expect_word lanes, 0xFFFFFFFF

  // Every holder but the last waits for the spinners at the lower PC to yield. Below the retry
  // loop the holder also yields inside its own loop, and the spinners yield again to let it back.
#if SPIN_VARIANT == 3
  sct_expect_yields 2*(SPIN_THREADS-1)
#else
  sct_expect_yields SPIN_THREADS-1
#endif
