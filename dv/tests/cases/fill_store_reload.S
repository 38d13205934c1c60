#include "sct.inc"
#include "miss_rounds.inc"

// One line L per round. Warp 0 and the filler warps load words 1 to 31 of L, which misses, each
// filler three times, so the refill owes many answers. Lane 0 of warp 2 stores to word 0 of L and
// loads the word back, which must return its own store. It does so in three kinds of round
// (round mod 3):
//   0: after 0 to 3 loop turns (round mod 4);
//   1: right behind its own load of word 1 of L, so that the store is refused for order and
//      replayed when the line's MSHR frees;
//   2: as soon as its own load of word 1 of L is answered, while the other answers may still be
//      owed. Word 1 holds the address of word 0, which the store and the reload take.
// Between their loads of L and its answers the fillers run FMAs, multiplies and cached loads into
// registers of every bank, which holds off the writebacks after the refill's last beat.
#ifndef THREADS
#define THREADS 256
#endif
#define ROUNDS 48
#define TURNS 6
#define STORED 0x5A5A0000

  .section .text.kernel
  .globl kernel
kernel:
  miss_setup writer

  // OTHER WARPS: PIPE AND WRITEBACK LOAD
  miss_filler_setup
filler_round:
  bar.sync
  lw a3, 0(t1)
  lw t2, 0(t1)
  lw s0, 0(t1)
  miss_filler_work TURNS
  miss_next_round filler_round, ROUNDS

  // WARP 0: THE MISS ON L
reader:
  miss_lane_word
reader_round:
  bar.sync
  lw a3, 0(t1)
  add a5, a5, a3
  miss_next_round reader_round, ROUNDS

  // WARP 2, LANE 0: STORE AND RELOAD OF WORD 0
writer:
  bnez a1, leave
  la s1, reloaded
  li t2, STORED
  li a3, 0
  li ra, 0
writer_round:
  bar.sync
  mv t1, s0
  bnez ra, 2f
  andi t0, a4, 3
  beqz t0, 4f
1:
  addi t0, t0, -1
  bnez t0, 1b
  j 4f
2:
  li t0, 1
  bne ra, t0, 3f
  lw a3, 4(s0)
  j 4f
3:
  lw t1, 4(s0)
4:
  sw t2, 0(t1)
  lw gp, 0(t1)
  sw gp, 0(s1)
  add a5, a5, a3
  addi s0, s0, 128
  addi s1, s1, 4
  addi t2, t2, 1
  addi ra, ra, 1
  li t0, 3
  bne ra, t0, 5f
  li ra, 0
5:
  addi a4, a4, 1
  li t0, ROUNDS
  bne a4, t0, writer_round

  miss_finish

  .data
  .align 7
lines:
  .set round, 0
  .rept ROUNDS
  .word 0x00A00000 + (round << 8)
  .word lines + 128 * round
  .set word, 2
  .rept 30
  .word 0x00A00000 + (round << 8) + word
  .set word, word + 1
  .endr
  .set round, round + 1
  .endr

  miss_memory THREADS, ROUNDS * 4, 82
  .set round, 0
  .rept ROUNDS
  sct_expect_word reloaded + 4 * round, STORED + round
  sct_expect_word lines + 128 * round, STORED + round
  .set round, round + 1
  .endr
