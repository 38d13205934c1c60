#include "sct.inc"

#ifndef SLOW_WARPS
#define SLOW_WARPS 8
#endif
#ifndef SLOW_LINE
#define SLOW_LINE 5
#endif
#if defined(SLOW_AND)
#define SLOW_ATOMIC amoand.w x0, x7, (x3)
#elif defined(SLOW_LR)
#define SLOW_ATOMIC lr.w x9, (x3)
#else
#define SLOW_ATOMIC amoadd.w x9, x7, (x3)
#endif
#define SLOW_WORDS (32 * SLOW_WARPS)
#if defined(SLOW_LINE_PER_WARP) && SLOW_WARPS != 8
#error "one line per warp is written for eight warps"
#endif
#define SLOW_SEED 0x5A3C0000

// One CTA of SLOW_WARPS warps shares a region of SLOW_WARPS lines. Thread (w, l) owns word
// SLOW_WARPS * l + w, so every line holds lanes of every warp. Warp 0 loads its own words after
// the barrier and misses on every line, and the harness answers the refill of line SLOW_LINE
// 300 to 2,300 cycles after its AR. Every other warp waits 2 to 17 loop turns and then runs one
// atomic on its own word, so its line requests meet the slow refill and are refused for order.
// Every atomic must be accepted once the refill is done. With SLOW_LINE_PER_WARP, warp w owns
// line w, warp 0 loads four words of every line and every line is slow.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_LANE
  sct.id a1, SCT_ID_WARP

  // OWN WORD IN X3
  la x3, words
#ifdef SLOW_LINE_PER_WARP
  slli t0, a1, 5
  add t0, t0, a0
#else
  li t0, SLOW_WARPS
  mul t0, t0, a0
  add t0, t0, a1
#endif
  slli t0, t0, 2
  add x3, x3, t0
  li x7, 1
  bar.sync
  bnez a1, atomic

  // WARP 0: MISS ON EVERY LINE
#ifdef SLOW_LINE_PER_WARP
  andi t1, a0, 7
  srli t0, a0, 3
  slli t1, t1, 5
  add t0, t0, t1
  slli t0, t0, 2
  la x3, words
  add x3, x3, t0
#endif
  lw x9, 0(x3)
  exit

  // OTHER WARPS: DELAY, THEN ONE ATOMIC
  // The delay is taken without a divide, because the iterative divider would hold the warps
  // back for hundreds of cycles.
atomic:
  li t0, 13
  mul t0, t0, a1
  andi t0, t0, 15
  addi t0, t0, 2
1:
  addi t0, t0, -1
  bnez t0, 1b
  SLOW_ATOMIC
  exit

  .data
  .align 10
words:
  .set index, 0
  .rept SLOW_WORDS
  .word SLOW_SEED + 0x10203 * index
  .set index, index + 1
  .endr

#ifdef SLOW_LINE_PER_WARP
  sct_slow_read words, words + 4 * SLOW_WORDS, 300, 2300
  // Warp 0 reads words that the atomics change, and the specification lets such a load return
  // either value unless the atomic was acknowledged before the load issued.
  sct_racy words + 128, words + 4 * SLOW_WORDS
#else
  sct_slow_read words + 128 * SLOW_LINE, words + 128 * (SLOW_LINE + 1), 300, 2300
#endif
  sct_launch kernel, 0, 32 * SLOW_WARPS, 32
  sct_expect_done 0, 0
  sct_expect_apb 0x12C, 1

  // FINAL WORDS
  .set index, 0
  .rept SLOW_WORDS
  .set value, SLOW_SEED + 0x10203 * index
#ifdef SLOW_LINE_PER_WARP
  .set owner, index / 32
#else
  .set owner, index % SLOW_WARPS
#endif
  .if owner != 0
#if defined(SLOW_AND)
  .set value, value & 1
#elif !defined(SLOW_LR)
  .set value, value + 1
#endif
  .endif
  sct_expect_word words + 4 * index, value
  .set index, index + 1
  .endr
