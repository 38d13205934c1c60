#include "sct.inc"

// Warp 1 stores to line S, whose write response takes 150 cycles. Warp 0's FENCE reaches the
// L1D behind that store and waits for it. Warp 1 then loads line M, whose refill is allocated
// after the FENCE started and has a read latency of 400, so it is still open when the FENCE
// completes and becomes stale. The harness changes a word of M 30 cycles after that refill's
// AR. Warp 0's load of M after the FENCE must not merge into the stale MSHR, so it takes a
// second MSHR for M while the first is still reading. Whether the change comes before the FENCE
// completes depends on the write response, so both warps may see the old or the new word, and
// it is declared racy. Every other word must come back exactly. Four rounds.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_LANE
  sct.id a2, SCT_ID_WARP
  slli t0, a1, 2
  la s0, loaded
  add s0, s0, t0
  la x3, stored
  add x3, x3, t0
  la s1, results
  slli t0, a0, 2
  add s1, s1, t0
  li a4, 4

1:
  bar.sync
  bnez a2, 2f

  // WARP 0: FENCE BEHIND THE STORE, THEN THE LOAD OF M
  li t0, 1
  li t1, 2
  li t2, 3
  li a3, 4
  li a5, 5
  li t0, 6
  fence
  lw a3, 0(s0)
  sw a3, 0(s1)
  j 4f

  // WARP 1: STORE TO S, THEN THE REFILL OF M
2:
  addi a5, a1, 100
  sw a5, 0(x3)
  li t0, 1
  li t1, 2
  li t2, 3
  li a3, 4
  li a5, 5
  li t0, 6
  li t1, 7
  li t2, 8
  li a3, 9
  li a5, 10
  li t0, 11
  li t1, 12
  li t2, 13
  li a3, 14
  li a5, 15
  li t0, 16
  lw a3, 0(s0)
  sw a3, 0(s1)

4:
  addi s0, s0, 128
  addi x3, x3, 128
  addi s1, s1, 256
  addi a4, a4, -1
  bnez a4, 1b
  exit

  .data
  .align 7
loaded:
  .set n, 0
  .rept 4 * 32
  .word 0x5000 + n
  .set n, n + 1
  .endr

  .bss
  .align 7
stored:
  .space 4 * 128
results:
  .space 4 * 256

  .set k, 0
  .rept 4
  sct_poke_on_ar loaded + 128 * k, 30, loaded + 128 * k + 4 * (5 * k + 2), 0xBAD00000 + k
  sct_racy loaded + 128 * k + 4 * (5 * k + 2), loaded + 128 * k + 4 * (5 * k + 3)
  .set k, k + 1
  .endr
  sct_launch kernel, 0, 64, 32
  sct_expect_done 0, 0
