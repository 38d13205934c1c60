#include "sct.inc"

#ifndef DIV_LOCK_THREADS
#define DIV_LOCK_THREADS 256
#endif
#ifndef DIV_LOCK_ITER
#define DIV_LOCK_ITER 4
#endif

// Every warp takes a global lock DIV_LOCK_ITER times, with a REMU and a DIV to x0 in every spin
// iteration and three divides in the critical section whose results make up the value that
// releases the lock. The lock word holds the count of critical sections shifted left by one,
// with bit 0 set while it is held. It starts held by the youngest warp, which enters its
// critical section at once, so the older warps spin on divides while the holder needs
// divide credits. Lane 0 alone reaches the lock, and a shuffle hands its result to the warp.
// Without the divide turn the holder could wait for a credit without bound while the spinners
// keep retiring, so such a run ends at the cycle limit of the test line. With DIV_LOCK_SHARED
// defined the lock is a shared word, which shortens the spin, and thread 0 copies it out.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_LANE
  sct.id a1, SCT_ID_WARP
  sct.id t2, SCT_ID_NWARPS
#ifdef DIV_LOCK_SHARED
  li s0, 0
  li t1, 1
  sts.w t1, 0(s0)
  bar.sync
#else
  la s0, lock
#endif
  li s1, DIV_LOCK_ITER
  li t1, 1
  addi a5, a1, 3
  addi a3, a0, 5
  li a4, -987654321
  xor a4, a4, a0
  li a2, 0
  li x4, 0

  addi t2, t2, -1
  bne a1, t2, spin
  li t0, 1
  j critical

  // SPIN
  // The REMU result is summed one iteration later, so the next divides issue before it returns.
spin:
  add a2, a2, x4
  remu x4, a4, a3
  div x0, a4, a3
  addi a3, a3, 1
  cb.add 0
  bnez a0, 1f
#ifdef DIV_LOCK_SHARED
  amos.or t0, t1, s0
#else
  amoor.w t0, t1, (s0)
#endif
1:
  cb.wait 0
  shfl.idx t0, t0, x0
  andi t2, t0, 1
  bnez t2, spin

  // CRITICAL SECTION
  // With c the count and k = warp + 3: (c + 1) k / k, (c + 1) k rem k and (c + 1) k / (c + 1) - k.
critical:
  srli x1, t0, 1
  mul x2, x1, a5
  add x2, x2, a5
  divu x1, x2, a5
  rem x3, x2, a5
  add x1, x1, x3
  divu x3, x2, x1
  sub x3, x3, a5
  add x1, x1, x3
  slli x2, x1, 1

  // RELEASE
  cb.add 1
  bnez a0, 2f
#ifdef DIV_LOCK_SHARED
  amos.swap x0, x2, s0
#else
  amoswap.w x0, x2, (s0)
#endif
2:
  cb.wait 1
  addi s1, s1, -1
  bnez s1, spin

  // The spin quotients depend on the order in which the warps took the lock.
  add a2, a2, x4
  sct.id t0, SCT_ID_TID
  slli t0, t0, 2
  la t1, spins
  add t1, t1, t0
  sw a2, 0(t1)
#ifdef DIV_LOCK_SHARED
  bar.sync
  bnez t0, 3f
  lds.w t1, 0(x0)
  la t2, lock
  sw t1, 0(t2)
3:
#endif
  exit

  .data
  .align 7
lock:
  .word 1

  .bss
  .align 7
spins:
  .space 4 * DIV_LOCK_THREADS

#ifdef DIV_LOCK_SHARED
  sct_launch kernel, 0, DIV_LOCK_THREADS, 32, 1024
#else
  sct_launch kernel, 0, DIV_LOCK_THREADS, 32
#endif
  sct_expect_done 0, 0
  sct_expect_word lock, DIV_LOCK_THREADS / 32 * DIV_LOCK_ITER * 2
