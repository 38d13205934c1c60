#include "sct.inc"

// Sixteen CTAs of two warps trap on misaligned loads whose lines return within a few cycles of
// each other. In each CTA one warp traps on lane 31 of a global load at its refill, and the
// other waits for its own refill and then traps on lanes 16 to 31 of a shared load. The jitter
// lines up trapping writebacks of the load and shared-memory sources in both partitions. Both
// destinations are written first, so every trapping writeback merges and waits a cycle for the
// collector.
  .section .text.kernel
  .globl kernel
kernel:
  li a4, 0
  li a5, 0
  sct.id a0, SCT_ID_LANE
  sct.id a1, SCT_ID_WARP
  sct.id a2, SCT_ID_CTA
  slli t0, a2, 1
  add t0, t0, a1
  slli t0, t0, 7
  la s0, block
  add s0, s0, t0
  slli t1, a0, 2
  add s0, s0, t1
  add t2, a1, a2
  andi t2, t2, 1
  bnez t2, shared

  // GLOBAL LOAD, LANE 31 MISALIGNED
  addi t0, a0, 1
  srli t0, t0, 5
  add s0, s0, t0
  lw a5, 0(s0)
  add a5, a5, a5
  exit

  // SHARED LOAD BEHIND A REFILL, LANES 16 TO 31 MISALIGNED
shared:
  lw a5, 0(s0)
  srli t0, a0, 4
  slli t0, t0, 1
  add t1, t1, t0
  add t1, t1, a5
  lds.w a4, 0(t1)
  add a4, a4, a4
  exit

  .data
  .align 7
block:
  .space 128 * 32

  .set c, 0
  .rept 16
  sct_launch kernel, c, 64, 32, 1024
  .set c, c + 1
  .endr
  .set c, 0
  .rept 16
  sct_expect_done c, 1, 5
  .set c, c + 1
  .endr
