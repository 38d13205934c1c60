#include "sct.inc"

// Warp 0 loads line L. Warp w of the others waits w loop turns after the CTA barrier and then
// stores to L, so warps 1 and 2 store about 50 and 90 cycles after warp 0's load issues. The
// last beat of the refill comes 43 to 106 cycles after that issue (read latency 30 and a sweep
// over 64 values, one cycle more each round), so each of the two stores is refused for order at
// every distance from the last beat in that range, and in some round its refusal reaches the
// scheduler in the very cycle of the free it waits for. A refusal lost there is never woken,
// because nothing else frees an MSHR before the next round, which waits for it at the barrier.
// Loads take words 16 to 31 and stores bytes 0 to 55. 64 rounds, one line each.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_LANE
  sct.id a2, SCT_ID_WARP
  la s0, lines
  andi t0, a1, 15
  slli t0, t0, 2
  addi t0, t0, 64
  add t1, s0, t0
  addi t0, a2, -1
  slli t0, t0, 3
  andi t2, a1, 7
  add t0, t0, t2
  add t2, s0, t0
  mv s1, a2
  li a4, 64
  li a5, 0

1:
  bar.sync
  bnez a2, 2f

  // WARP 0: REFILL OF L
  lw a3, 0(t1)
  add a5, a5, a3
  j 4f

  // OTHER WARPS: DELAY, THEN STORE TO L
2:
  mv t0, s1
3:
  addi t0, t0, -1
  bnez t0, 3b
  sb a0, 0(t2)

4:
  addi t1, t1, 128
  addi t2, t2, 128
  addi a4, a4, -1
  bnez a4, 1b

  la s1, results
  slli t0, a0, 2
  add s1, s1, t0
  sw a5, 0(s1)
  exit

  .bss
  .align 7
lines:
  .space 64 * 128
results:
  .space 1024

  sct_fill lines, 64 * 128, 73
  sct_launch kernel, 0, 256, 32
  sct_expect_done 0, 0
