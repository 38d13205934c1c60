#include "sct.inc"

#ifndef ORDER_WAIT_WARPS
#define ORDER_WAIT_WARPS 3
#endif
#ifndef ORDER_WAIT_RELEASER
#define ORDER_WAIT_RELEASER 2
#endif
#ifndef ORDER_WAIT_SPIN_REFUSED
#define ORDER_WAIT_SPIN_REFUSED 0
#endif
#define ORDER_WAIT_THREADS (32 * ORDER_WAIT_WARPS)
#define ORDER_WAIT_ROUNDS 16

// Two warps spin on a lock word with a load and a FENCE on every pass, so every pass misses the
// lock line again once a FENCE has invalidated it. The third warp works for a while and then
// releases the lock with a store of zero, which meets the line with a miss in flight and is
// refused for order. Its wake comes when a fill slot frees, and a spinner that misses the line
// again before the replay would refill the line, so the refused store holds the line and that
// miss is refused behind it. Only the release store writes a line that is ever loaded, so
// REPLAY_ORDER counts its refusals and those of the spinners' loads behind it. One CTA per round, each with
// its own lock line. The round sets the releaser's work and a delay that every spinner but warp 0
// adds to every pass, so the spinners drift against each other at a different rate in every
// round. The releaser is warp 2 here (both spinners in partition 0 of the Small build, one in
// each partition of the Large build) and warp 1 in the Large variant (both spinners in
// partition 0, the releaser alone in partition 1). The crowd variants let every other warp
// spin, so that a spinner misses the line while the release store holds it, and ask for a
// replay of the spinning load, which nothing but the hold can refuse.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_LANE
  sct.id a1, SCT_ID_WARP
  sct.id a4, SCT_ID_CTA

  // LINES OF THIS ROUND
  la s0, lock
  slli t0, a4, 7
  add s0, s0, t0
  la a2, count
  add a2, a2, t0
  la s1, results
  li t1, ORDER_WAIT_WARPS
  mul t1, t1, a4
  add t1, t1, a1
  slli t1, t1, 7
  add s1, s1, t1
  slli t0, a0, 2
  add s1, s1, t0
  li t0, ORDER_WAIT_RELEASER
  beq a1, t0, releaser

  // SPINNER
  // Pass counts depend on timing, and the lockstep model follows them through the racy loads of
  // the lock word.
  li a5, 0
  beqz a1, 1f
  andi a5, a4, 7
1:
  li a3, 0
2:
spin:
  lw t1, 0(s0)
  fence
  addi a3, a3, 1
  mv t2, a5
3:
  beqz t2, 4f
  addi t2, t2, -1
  j 3b
4:
  bnez t1, 2b
  j finish

  // RELEASER
releaser:
  li t1, 5
  mul t1, t1, a4
  addi t1, t1, 16
  mv a3, a0
5:
  xor a3, a3, t1
  addi t1, t1, -1
  bnez t1, 5b
release:
  sw zero, 0(s0)

  // RESULTS
finish:
  slli t0, a1, 16
  or a3, a3, t0
  sw a3, 0(s1)
  li t0, 1
  amoadd.w x0, t0, (a2)
  exit

  .data
  .align 7
lock:
  .rept ORDER_WAIT_ROUNDS
  .word 1
  .align 7
  .endr
count:
  .space 128 * ORDER_WAIT_ROUNDS

  .bss
  .align 7
results:
  .space 128 * ORDER_WAIT_WARPS * ORDER_WAIT_ROUNDS

  sct_racy lock, lock + 128 * ORDER_WAIT_ROUNDS
  .set round, 0
  .rept ORDER_WAIT_ROUNDS
  .if round
  sct_phase
  .endif
  sct_launch kernel, round, ORDER_WAIT_THREADS, 32
  sct_expect_done round, 0
  sct_expect_word lock + 128 * round, 0
  sct_expect_word count + 128 * round, ORDER_WAIT_THREADS
  .set round, round + 1
  .endr
  sct_expect_replay release, 1
  .if ORDER_WAIT_SPIN_REFUSED
  sct_expect_replay spin, 1
  .endif
  sct_expect_apb 0x12C, 1
