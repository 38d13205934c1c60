#include "sct.inc"

// Warp 0 loads line L, and the harness changes a word of L one cycle after the refill's AR, so
// the refill carries the old value. Warp 1 runs a FENCE about 35 cycles after that AR, well
// inside the read latency of 120 to 136 cycles, so the FENCE finds the MSHR of L open and must
// wait for its fill before it invalidates. Warp 1's next load of L must see the new value. Each
// round makes two reads, so a sweep over 17 values gives the refill of L each of the 17
// latencies once, and its last beat meets the FENCE's wait at 17 different phases. Seventeen
// rounds, one line each, separated by the CTA barrier.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_LANE
  sct.id a2, SCT_ID_WARP
  la s0, lines
  slli t0, a1, 2
  add s0, s0, t0
  la s1, results
  slli t0, a0, 2
  add s1, s1, t0
  li a4, 17

1:
  bar.sync
  bnez a2, 2f

  // WARP 0: REFILL OF L
  lw a3, 0(s0)
  sw a3, 0(s1)
  j 4f

  // WARP 1: FENCE WHILE THE REFILL IS OUT
2:
  li t0, 1
3:
  addi t0, t0, -1
  bnez t0, 3b
  fence
  lw a3, 0(s0)
  sw a3, 0(s1)

4:
  addi s0, s0, 128
  addi s1, s1, 256
  addi a4, a4, -1
  bnez a4, 1b
  exit

  .data
  .align 7
lines:
  .set n, 0
  .rept 17 * 32
  .word 0x3000 + n
  .set n, n + 1
  .endr

  .bss
  .align 7
results:
  .space 17 * 256

  .set k, 0
  .rept 17
  sct_poke_on_ar lines + 128 * k, 1, lines + 128 * k + 4 * (k & 31), 0xF00D0000 + k
  sct_expect_word results + 256 * k + 128 + 4 * (k & 31), 0xF00D0000 + k
  sct_expect_word results + 256 * k + 4 * (k & 31), 0x3000 + 32 * k + (k & 31)
  .set k, k + 1
  .endr
  sct_launch kernel, 0, 64, 32
  sct_expect_done 0, 0
