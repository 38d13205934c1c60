#include "sct.inc"

// Warp 3 stores to line S (write latency 300), and warp 1's FENCE waits for that store. Warp 2
// then sends one atomic to word 24 of line L (atomic latency 1200), and warp 4 loads line Z into
// the first MSHR. Warp 0 loads L, whose refill takes the second MSHR and holds its AR for the
// atomic. The FENCE completes while that refill is still held, so it turns stale. After Z's
// refill has freed the first MSHR, warp 0 loads L again, and this miss takes the first MSHR, also
// held for the atomic. When the atomic is answered both ARs may leave, the lower MSHR first, and
// the harness changes word 5 of L one cycle after the first AR of L. Each load of lane 5 may
// return the old or the new word, but the later load must never return the old word when the
// earlier one returned the new one, so lane 5's flag must stay zero.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_LANE
  sct.id a2, SCT_ID_WARP
  andi t0, a1, 15
  slli t0, t0, 2
  la s0, line_l
  add s0, s0, t0
  slli s1, a0, 2
  beqz a2, first
  li t1, 1
  beq a2, t1, fencer
  li t1, 2
  beq a2, t1, atomic
  li t1, 3
  beq a2, t1, store
  j other

  // Each warp starts at the barrier in an instruction line that it fetched before, and its
  // delay loop of about 35 cycles a pass sets when its access leaves.

  // WARP 0: TWO LOADS OF L
  .balign 128
first:
  bar.sync
  li t1, 7
1:
  addi t1, t1, -1
  bnez t1, 1b
  lw x4, 0(s0)
  li t1, 14
2:
  addi t1, t1, -1
  bnez t1, 2b
  lw x3, 0(s0)
  li t1, 0xBEE00005
  xor t1, x4, t1
  seqz t1, t1
  li t2, 5 * 9 + 2
  xor t2, x3, t2
  seqz t2, t2
  and t1, t1, t2
  la t2, flags
  add t2, t2, s1
  sw t1, 0(t2)
  la t2, first_values
  add t2, t2, s1
  sw x4, 0(t2)
  la t2, second_values
  add t2, t2, s1
  sw x3, 0(t2)
  exit

  // WARP 1: FENCE BEHIND THE STORE
  .balign 128
fencer:
  bar.sync
  li t1, 2
3:
  addi t1, t1, -1
  bnez t1, 3b
  fence
  exit

  // WARP 2: ONE ATOMIC TO L
  .balign 128
atomic:
  bar.sync
  li t1, 3
4:
  addi t1, t1, -1
  bnez t1, 4b
  bnez a1, 5f
  la t1, line_l + 96
  li t2, 1
  amoadd.w t2, t2, (t1)
5:
  exit

  // WARP 3: STORE TO S
  .balign 128
store:
  bar.sync
  la t1, line_s
  slli t2, a1, 2
  add t1, t1, t2
  sw a1, 0(t1)
  exit

  // WARP 4: LOAD OF Z
  .balign 128
other:
  bar.sync
  li t1, 4
6:
  addi t1, t1, -1
  bnez t1, 6b
  la t1, line_z
  slli t2, a1, 2
  add t1, t1, t2
  lw t2, 0(t1)
  add t2, t2, t2
  exit

  .data
  .align 7
line_l:
  .set n, 0
  .rept 32
  .word n * 9 + 2
  .set n, n + 1
  .endr
line_z:
  .set n, 0
  .rept 32
  .word n * 7 + 1
  .set n, n + 1
  .endr

  .bss
  .align 7
line_s:
  .space 128
flags:
  .space 640
first_values:
  .space 640
second_values:
  .space 640

  sct_poke_on_ar line_l, 1, line_l + 20, 0xBEE00005
  sct_racy line_l + 20, line_l + 24
  sct_launch kernel, 0, 160, 32
  sct_expect_word flags + 20, 0
  sct_expect_done 0, 0
