#include "sct.inc"

// Warp 0 first caches lines 0 to 30 of a block. After the barrier, warps 1 and 2 each gather 32
// lines, which fills the MSHRs and the miss queue. Warp 0 then loads with lanes 0 to 29 in the
// cached lines 0 to 29, lane 30 in line 31, which misses, and lane 31 misaligned. Line 31 is
// refused for an MSHR and replayed, and the misaligned lane is reported when the load retires,
// so the abort comes after the replay. Warp 3 issues ALU instructions until the abort, so the
// retire trace shows when it came. The report must carry warp 0's misaligned lane.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a1, SCT_ID_WARP
  sct.id a2, SCT_ID_LANE
  la s0, block
  bnez a1, others

  // WARP 0: CACHE LINES 0 TO 30, THEN THE SPLIT LOAD
  // Before the barrier lane 31 reads line 30. Afterwards lane 30 reads line 31 and lane 31
  // reads one byte into line 0.
  addi t0, a2, 1
  srli t0, t0, 5
  sub t1, a2, t0
  slli t1, t1, 7
  add t1, s0, t1
  lw a3, 0(t1)
  add a3, a3, a3
  bar.sync
  li t1, 8
5:
  addi t1, t1, -1
  bnez t1, 5b
  addi t1, a2, 2
  srli t1, t1, 5
  add t1, a2, t1
  andi t1, t1, 31
  slli t1, t1, 7
  add t1, t1, t0
  add t1, s0, t1
  lw x4, 0(t1)
  add x4, x4, a3
  exit

others:
  li t0, 3
  beq a1, t0, spin
  li t0, 2
  bgtu a1, t0, idle
  j gather

  // WARP 3: ALU INSTRUCTIONS UNTIL THE ABORT
  // One pass before the barrier brings the loop into the instruction cache.
spin:
  li a5, 1
  li a4, 0
3:
  addi x1, x1, 1
  addi x2, x2, 1
  addi x3, x3, 1
  addi x4, x4, 1
  addi x5, x5, 1
  addi x6, x6, 1
  addi x7, x7, 1
  addi x9, x9, 1
  addi x11, x11, 1
  addi x12, x12, 1
  addi x13, x13, 1
  addi x1, x1, 1
  addi x2, x2, 1
  addi x3, x3, 1
  addi x4, x4, 1
  addi x5, x5, 1
  addi x6, x6, 1
  addi x7, x7, 1
  addi x9, x9, 1
  addi x11, x11, 1
  addi x12, x12, 1
  addi x13, x13, 1
  addi a5, a5, -1
  bnez a5, 3b
  bnez a4, 4f
  li a4, 1
  li a5, 300
  bar.sync
  j 3b
4:
  exit

  // WARPS 1 AND 2: ONE GATHER OF 32 LINES EACH
gather:
  bar.sync
  la s1, filler
  addi t0, a1, -1
  slli t0, t0, 12
  add s1, s1, t0
  slli t1, a2, 7
  add s1, s1, t1
  lw x4, 0(s1)
  add x4, x4, x4
  exit

idle:
  bar.sync
  exit

  .data
  .align 7
block:
  .set n, 0
  .rept 32 * 32
  .word n * 9 + 4
  .set n, n + 1
  .endr

  .bss
  .align 7
filler:
  .space 64 * 128

  sct_launch kernel, 0, 256, 32
  sct_expect_done 0, 1, 5
