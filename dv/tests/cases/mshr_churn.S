#include "sct.inc"

#ifndef WARPS
#define WARPS 8
#endif
#ifndef SHARE
#define SHARE 0
#endif

// Every warp keeps four loads in flight: a gather over lines of its own (32, or 8 with SHARE 2,
// where four lanes share a line), a line of its own, a gather over the neighbour warp's lines, which merges with
// its misses or waits behind them, and a second line. The warps far outnumber the MSHRs and the
// pending-request table, so loads are refused and replayed while the read latency sweep frees
// MSHRs one at a time. A second round gathers fresh lines and the first round's lines again, and
// each thread stores what it loaded.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_WARP
  sct.id a2, SCT_ID_LANE
  slli t1, a2, 2

  // gather of the warp's own lines
  la s0, gather
  srli t0, a2, SHARE
  slli t2, a1, 5 - SHARE
  add t0, t0, t2
  slli t0, t0, 7
  add s0, s0, t0
  andi t0, a2, 7
  slli t0, t0, 2
  add s0, s0, t0

  // gather of the neighbour's lines, one lane over
  addi t2, a1, 1
  li x3, WARPS
  remu t2, t2, x3
  xori t0, a2, 1
  srli t0, t0, SHARE
  slli t2, t2, 5 - SHARE
  add t0, t0, t2
  la s1, gather
  slli t0, t0, 7
  add s1, s1, t0
  addi s1, s1, 32

  // two lines of the warp's own
  la x4, lines
  slli t0, a1, 8
  add x4, x4, t0
  add x4, x4, t1

  // FIRST ROUND
gather_own:
  lw a3, 0(s0)
  lw a4, 0(x4)
gather_next:
  lw a5, 0(s1)
  lw a1, 128(x4)
  add a3, a3, a4
  xor a3, a3, a5
  add a3, a3, a1

  // SECOND ROUND
  li t0, WARPS * 4096 >> SHARE
  add t1, s0, t0
  lw a4, 0(t1)
  lw a5, 64(s0)
  lw a1, 4(x4)
  lw t2, 64(s1)
  add a3, a3, a4
  xor a3, a3, a5
  add a3, a3, a1
  xor a3, a3, t2

  la t1, results
  slli t0, a0, 2
  add t1, t1, t0
  sw a3, 0(t1)
  exit

  .data
  .align 7
gather:
  .space WARPS * 8192 >> SHARE
lines:
  .space WARPS * 256
results:
  .space WARPS * 128

  sct_fill gather, WARPS * 8192 >> SHARE, 821
  sct_fill lines, WARPS * 256, 822
  sct_launch kernel, 0, WARPS * 32, 32
  sct_expect_done 0, 0
  sct_expect_replay gather_own
  sct_expect_apb 0x124, 1
  sct_expect_apb 0x168, 1
