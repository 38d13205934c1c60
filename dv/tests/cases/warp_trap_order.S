#include "sct.inc"

// One warp, two loads: the first misses on a line whose beats answer SLVERR 600 cycles later,
// the second hits a cached line with lane 7 misaligned. The second load retires first.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_LANE
  la s0, good
  slli t0, a0, 2
  add s0, s0, t0
  lw t1, 0(s0)
  add t1, t1, t1
  la s1, bad
  add s1, s1, t0
  // lane 7 one byte further, without a branch
  addi t2, a0, -7
  seqz t2, t2
  add a3, s0, t2
  lw a4, 0(s1)
  lw a5, 0(a3)
  add a4, a4, a5
  exit

  .data
  .align 7
good:
  .set n, 0
  .rept 32
  .word n * 3 + 1
  .set n, n + 1
  .endr
bad:
  .set n, 0
  .rept 32
  .word n * 7 + 2
  .set n, n + 1
  .endr

  sct_rderr bad, bad + 128, 2
  sct_launch kernel, 0, 32, 32
  sct_expect_done 0, 1, 5
