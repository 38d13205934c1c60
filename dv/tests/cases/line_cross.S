#include "sct.inc"

// A warp load whose lanes 0..30 fall in line L and lane 31 in line L+1, then partial-line writes
// of one register from several lines under MSHR pressure.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_LANE
  la s0, source
  la s1, results
  slli t0, a0, 2

  // LANES 0..30 IN L, LANE 31 IN L+1
  sct.id t1, SCT_ID_WARP
  slli t1, t1, 8
  add t2, s0, t1
  addi t2, t2, 4
  slli t1, a1, 2
  add t2, t2, t1
  lw a2, 0(t2)
  add t2, s1, t0
  sw a2, 0(t2)

  // SPREAD OVER MANY LINES, DESTINATION EQUAL TO THE ADDRESS REGISTER
  slli t1, a0, 7
  add a3, s0, t1
  lw a3, 0(a3)
  li t1, 1024
  add t2, t2, t1
  sw a3, 0(t2)

  // STORE CROSSING THE SAME LINE BOUNDARY
  sct.id t1, SCT_ID_WARP
  slli t1, t1, 8
  la t2, crossing
  add t2, t2, t1
  addi t2, t2, 4
  slli t1, a1, 2
  add t2, t2, t1
  sw a0, 0(t2)
  exit

  .data
  .align 7
source:
  .set n, 0
  .rept 4096
  .word (n * 2654435761 + 12345) & 0xFFFFFFFF
  .set n, n + 1
  .endr

  .bss
  .align 7
results:
  .space 2048
crossing:
  .space 1024

  sct_launch kernel, 4, 96, 32
  sct_expect_done 4, 0
  sct_spike
