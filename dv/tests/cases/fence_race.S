#include "sct.inc"

// Warp 0 loads line L with a read latency of 128. Warp 1 runs eight ALU instructions and then
// a FENCE, which issues about 20 cycles after the refill's AR, so the FENCE reaches the L1D with
// the MSHR of L open and waits for it. The harness changes a word of L 70 cycles after that AR,
// while the FENCE waits. The write came after the FENCE was issued, so warp 1's next load of the
// word may return the old or the new value, and the word is declared racy. Every other word of
// L must come back exactly. Eight rounds.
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
  li a4, 8

1:
  bar.sync
  bnez a2, 2f

  // WARP 0: REFILL OF L
  lw a3, 0(s0)
  sw a3, 0(s1)
  j 4f

  // WARP 1: FENCE BEFORE THE WRITE
2:
  li t0, 1
  li t1, 2
  li t2, 3
  li a3, 4
  li a5, 5
  li t0, 6
  li t1, 7
  li t2, 8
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
  .rept 8 * 32
  .word 0x4000 + n
  .set n, n + 1
  .endr

  .bss
  .align 7
results:
  .space 8 * 256

  .set k, 0
  .rept 8
  sct_poke_on_ar lines + 128 * k, 70, lines + 128 * k + 4 * (3 * k + 1), 0xBEE00000 + k
  sct_racy lines + 128 * k + 4 * (3 * k + 1), lines + 128 * k + 4 * (3 * k + 2)
  .set k, k + 1
  .endr
  sct_launch kernel, 0, 64, 32
  sct_expect_done 0, 0
