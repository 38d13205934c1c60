#include "sct.inc"

// Warp 7 loads a line whose beats all answer SLVERR, so that load retires with cause 7 on every
// lane when its data return 600 cycles later. Warps 1 to 6 keep their misses in flight. Before
// that, warp 0 issues a load with lanes 0 to 15 in a line it has cached, lanes 16 to 30 in a line
// that misses and lane 31 misaligned, which retires with cause 5 only after its own refill,
// hundreds of cycles after warp 7's load. A misaligned access is reported when its instruction
// retires, so warp 7's trap is the first of the CTA and the report must carry it.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a1, SCT_ID_WARP
  sct.id a2, SCT_ID_LANE
  la s0, lines
  slli t1, a2, 2
  li t0, 7
  beq a1, t0, error
  beqz a1, first

  // WARPS 1 TO 6: TEN MISSES EACH
  bar.sync
  li t0, 6
1:
  addi t0, t0, -1
  bnez t0, 1b
  addi t0, a1, -1
  li t2, 1280
  mul t0, t0, t2
  add s0, s0, t0
  addi s0, s0, 256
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

  // WARP 7: THE ERRORED LINE
error:
  bar.sync
  la s1, errored
  add s1, s1, t1
  lw x5, 0(s1)
  add x5, x5, x5
  exit

  // WARP 0: CACHE THE FIRST LINE, THEN THE SPLIT LOAD
first:
  lw t0, 0(s0)
  add t0, t0, t0
  bar.sync
  li t1, 14
2:
  addi t1, t1, -1
  bnez t1, 2b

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
  .word n * 5 + 11
  .set n, n + 1
  .endr
errored:
  .set n, 0
  .rept 32
  .word 0xE0000 + n
  .set n, n + 1
  .endr

  sct_rderr errored, errored + 128, 2
  sct_launch kernel, 0, 256, 32
  sct_expect_done 0, 1, 7
