#include "sct.inc"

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
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_LANE
  sct.id a2, SCT_ID_WARP
  la s0, lines
  li a4, 0
  li a5, 0
  li t0, 2
  beqz a2, reader
  beq a2, t0, atomic

  // OTHER WARPS: PIPE AND WRITEBACK LOAD
  la s1, filler_lines
  slli t0, a2, 7
  add s1, s1, t0
  slli t0, a1, 2
  add s1, s1, t0
  li t0, 0x3FC00000
  fmv.w.x f1, t0
  li t0, 0x40000000
  fmv.w.x f2, t0
  li t0, 0x3E800000
  fmv.w.x f3, t0
  mv t1, a1
  bnez t1, 1f
  li t1, 1
1:
  slli t1, t1, 2
  add t1, s0, t1
filler_round:
  bar.sync
  andi t0, a4, 2
  bnez t0, 5f
  lw a3, 0(t1)
  lw t2, 0(t1)
  lw s0, 0(t1)
5:
  li t0, TURNS
1:
  fmadd.s f4, f1, f2, f3
  fmadd.s f5, f1, f2, f3
  mul ra, t0, t0
  fmadd.s f6, f1, f2, f3
  fmadd.s f7, f1, f2, f3
  mul sp, t0, a1
  lw gp, 0(s1)
  fmadd.s f8, f1, f2, f3
  fmadd.s f9, f1, f2, f3
  mul tp, t0, a2
  fmadd.s f10, f1, f2, f3
  fmadd.s f11, f1, f2, f3
  addi t0, t0, -1
  bnez t0, 1b
  add a5, a5, gp
  add a5, a5, tp
  add a5, a5, a3
  add a5, a5, t2
  add a5, a5, s0
  addi t1, t1, 128
  addi a4, a4, 1
  li t0, ROUNDS
  bne a4, t0, filler_round
  j finish

  // WARP 0: THE LOAD OF L
reader:
  mv t1, a1
  bnez t1, 1f
  li t1, 1
1:
  slli t1, t1, 2
  add t1, s0, t1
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
  addi t1, t1, 128
  addi a4, a4, 1
  li t0, ROUNDS
  bne a4, t0, reader_round
  j finish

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

finish:
  la t0, results
  slli t1, a0, 2
  add t0, t0, t1
  sw a5, 0(t0)
leave:
  exit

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

  .bss
  .align 7
filler_lines:
  .space THREADS * 4
reloaded:
  .space ROUNDS * 8
results:
  .space THREADS * 4

  sct_fill filler_lines, THREADS * 4, 84
  sct_launch kernel, 0, THREADS, 32
  sct_expect_done 0, 0
  .set round, 0
  .rept ROUNDS
  sct_expect_word reloaded + 8 * round, 0x00C00000 + (round << 8)
  sct_expect_word reloaded + 8 * round + 4, 0x00C00000 + (round << 8) + ADDEND + round
  sct_expect_word lines + 128 * round, 0x00C00000 + (round << 8) + ADDEND + round
  .set round, round + 1
  .endr
