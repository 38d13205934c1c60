#include "sct.inc"

// Every warp reads three lines. The last read of warp 2 in CTA 0 is coalesced into one line
// whose fourth beat answers SLVERR, and only lane 5 takes its word from that beat, so CTA 0
// traps with cause 7 on lane 5 alone while its other misses are in flight. CTA 1 completes.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_CTA
  sct.id a2, SCT_ID_WARP
  sct.id a3, SCT_ID_LANE
  la s0, source
  slli t0, a1, 13
  add s0, s0, t0
  slli t0, a2, 10
  add s0, s0, t0

  // lane 5 takes word 24, the others words 0..23 of the line
  li t0, 24
  remu t1, a3, t0
  li t2, 5
  bne a3, t2, 1f
  li t1, 24
1:
  slli t1, t1, 2
  slli t2, a3, 2
  add t2, s0, t2
  lw a4, 256(t2)
  lw a5, 512(t2)
  add t1, s0, t1
  lw s1, 0(t1)
  add a4, a4, a5
  add a4, a4, s1
  la t0, results
  slli t1, a1, 10
  add t0, t0, t1
  slli t1, a0, 2
  add t0, t0, t1
  sw a4, 0(t0)
  exit

  .data
  .align 7
source:
  .set n, 0
  .rept 4096
  .word n * 3 + 1
  .set n, n + 1
  .endr

  .bss
  .align 7
results:
  .space 2048

  sct_rderr source + 2 * 1024 + 96, source + 2 * 1024 + 128, 2
  sct_launch kernel, 0, 128, 32
  sct_launch kernel, 1, 128, 32
  sct_expect_done 0, 1, 7
  sct_expect_done 1, 0
