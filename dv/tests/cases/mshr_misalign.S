#include "sct.inc"

// Warps 1 to 7 miss on 70 lines against a long read latency, which fills the MSHRs. Warp 0 then
// loads with lanes 0 to 15 in a line it has cached, lanes 16 to 30 in a line that misses and lane
// 31 misaligned, so the instruction is refused for MSHRs with lanes left and traps with cause 5.
// The CTA must report that trap once and retire the load once.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a1, SCT_ID_WARP
  sct.id a2, SCT_ID_LANE
  la s0, lines
  beqz a1, first

  // other warps: ten misses each, all in the entry line
  bar.sync
  addi t0, a1, -1
  li t1, 1280
  mul t0, t0, t1
  add s0, s0, t0
  addi s0, s0, 256
  slli t1, a2, 2
  add s0, s0, t1
  lw x1, 0(s0)
  lw x2, 128(s0)
  lw x3, 256(s0)
  lw x4, 384(s0)
  lw x5, 512(s0)
  lw x6, 640(s0)
  lw x7, 768(s0)
  lw x9, 896(s0)
  lw x12, 1024(s0)
  lw x13, 1152(s0)
  add x1, x1, x2
  add x1, x1, x3
  add x1, x1, x4
  add x1, x1, x5
  add x1, x1, x6
  add x1, x1, x7
  add x1, x1, x9
  add x1, x1, x12
  add x1, x1, x13
  exit

  // warp 0 caches the first line, then waits for the other warps' misses
first:
  lw t0, 0(s0)
  add t0, t0, t0
  bar.sync
  li t1, 10
1:
  addi t1, t1, -1
  bnez t1, 1b

  // lanes 16 to 31 move to the next line, and lane 31 one byte further
  slli t2, a2, 2
  srli x1, a2, 4
  slli x1, x1, 6
  add t2, t2, x1
  addi x3, a2, 1
  srli x3, x3, 5
  add t2, t2, x3
  add t2, s0, t2
  lw x4, 0(t2)
  add x4, x4, t0
  exit

  .data
  .align 7
lines:
  .set n, 0
  .rept 72 * 32
  .word n * 7 + 3
  .set n, n + 1
  .endr

  sct_launch kernel, 0, 256, 32
  sct_expect_done 0, 1, 5
