#include "sct.inc"

#ifndef PORT_WARPS
#define PORT_WARPS 8
#endif
#define PORT_ROUNDS 3
#define PORT_SEED 0x3C000000

// Every thread adds to the word of its lane in one shared line three times, back to back, and
// then increments a word of its own with LR and SC. Each instruction sends 32 lanes, and the
// harness takes an atomic request in about one cycle of twelve, so the core's atomic request
// queue and the LSU's atomic slots fill up and later atomics must be refused and replayed. The
// old values follow the order in which the L2 takes the requests, which the reference model
// follows. The final counters do not depend on that order.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_LANE
  sct.id a2, SCT_ID_WARP
  la s0, counters
  slli t0, a1, 2
  add s0, s0, t0
  la s1, own
  slli t0, a0, 2
  add s1, s1, t0

  // SHARED COUNTERS
  li a4, PORT_ROUNDS
  slli a3, a2, 4
  li a5, 0
1:
  add t1, a3, a4
  amoadd.w t2, t1, (s0)
  xor a5, a5, t2
  addi a4, a4, -1
  bnez a4, 1b

  // OWN WORD BY LR AND SC
  lr.w t1, (s1)
  addi t1, t1, 1
  sc.w t2, t1, (s1)
  la s1, results
  slli t0, a0, 3
  add s1, s1, t0
  sw a5, 0(s1)
  sw t2, 4(s1)
  exit

  .data
  .align 7
counters:
  .set index, 0
  .rept 32
  .word PORT_SEED + 0x01000100 * index
  .set index, index + 1
  .endr
own:
  .set index, 0
  .rept 32 * PORT_WARPS
  .word PORT_SEED + 0x00010000 + 7 * index
  .set index, index + 1
  .endr

  .bss
  .align 7
results:
  .space 8 * 32 * PORT_WARPS

  sct_launch kernel, 0, 32 * PORT_WARPS, 32
  sct_expect_done 0, 0
  sct_expect_apb 0x134, 1

  // FINAL WORDS
  // Warp w adds 16 w + r in rounds r = 1 to PORT_ROUNDS, and every SC succeeds because no other
  // thread touches the word.
  .set total, 0
  .set warp, 0
  .rept PORT_WARPS
  .set round, 1
  .rept PORT_ROUNDS
  .set total, total + 16 * warp + round
  .set round, round + 1
  .endr
  .set warp, warp + 1
  .endr
  .set index, 0
  .rept 32
  sct_expect_word counters + 4 * index, PORT_SEED + 0x01000100 * index + total
  .set index, index + 1
  .endr
  .set index, 0
  .rept 32 * PORT_WARPS
  sct_expect_word own + 4 * index, PORT_SEED + 0x00010000 + 7 * index + 1
  sct_expect_word results + 8 * index + 4, 0
  .set index, index + 1
  .endr
