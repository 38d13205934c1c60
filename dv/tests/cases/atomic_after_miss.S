#include "sct.inc"
#include "miss_rounds.inc"

// One line L per round, in four kinds of round (round mod 4):
//   0, 1: warp 0 loads words 1 to 31 of L, which misses, and lane 0 of warp 2 then runs an
//         amoadd.w on word 0 of L and loads the word again;
//   2, 3: the amoadd.w comes first, and warp 0's load of L follows while it may be in flight.
// In kinds 0 and 2 the reload's address waits for the atomic's response, in kinds 1 and 3 the
// reload issues right behind the atomic. The reload must return the atomic's result. The side
// that goes second waits one loop turn more every fourth round. In kinds 0 and 1 the filler warps
// also load words 1 to 31 of L three times each. They then run FMAs, multiplies and cached loads
// into registers of every bank, which holds off the writebacks of the refilled line.
#ifndef THREADS
#define THREADS 256
#endif
#define ROUNDS 48
#define TURNS 6
#define ADDEND 0x01010000

  .section .text.kernel
  .globl kernel
kernel:
  miss_setup atomic

  // OTHER WARPS: PIPE AND WRITEBACK LOAD
  miss_filler_setup
filler_round:
  bar.sync
  andi t0, a4, 2
  bnez t0, 5f
  lw a3, 0(t1)
  lw t2, 0(t1)
  lw s0, 0(t1)
5:
  miss_filler_work TURNS
  miss_next_round filler_round, ROUNDS

  // WARP 0: THE LOAD OF L
reader:
  miss_lane_word
reader_round:
  bar.sync
  andi t0, a4, 2
  beqz t0, 3f
  srli t0, a4, 2
  beqz t0, 3f
2:
  addi t0, t0, -1
  bnez t0, 2b
3:
  lw a3, 0(t1)
  add a5, a5, a3
  miss_next_round reader_round, ROUNDS

  // WARP 2, LANE 0: ATOMIC AND RELOAD OF WORD 0
atomic:
  bnez a1, leave
  la s1, reloaded
  li t2, ADDEND
atomic_round:
  bar.sync
  andi t0, a4, 2
  bnez t0, 3f
  srli t0, a4, 2
  beqz t0, 3f
2:
  addi t0, t0, -1
  bnez t0, 2b
3:
  andi t1, a4, 1
  amoadd.w a3, t2, (s0)
  bnez t1, 4f
  add s0, s0, a3
  sub s0, s0, a3
4:
  lw gp, 0(s0)
  sw a3, 0(s1)
  sw gp, 4(s1)
  addi s0, s0, 128
  addi s1, s1, 8
  addi t2, t2, 1
  addi a4, a4, 1
  li t0, ROUNDS
  bne a4, t0, atomic_round

  miss_finish

  .data
  .align 7
lines:
  .set round, 0
  .rept ROUNDS
  .set word, 0
  .rept 32
  .word 0x00C00000 + (round << 8) + word
  .set word, word + 1
  .endr
  .set round, round + 1
  .endr

  miss_memory THREADS, ROUNDS * 8, 84
  .set round, 0
  .rept ROUNDS
  sct_expect_word reloaded + 8 * round, 0x00C00000 + (round << 8)
  sct_expect_word reloaded + 8 * round + 4, 0x00C00000 + (round << 8) + ADDEND + round
  sct_expect_word lines + 128 * round, 0x00C00000 + (round << 8) + ADDEND + round
  .set round, round + 1
  .endr
