#include "sct.inc"

// Every lane of the eight warps gathers its own line, 256 lines a round, so the 32 MSHRs are
// always busy and the miss queue is never empty. In the next round each warp gathers the lines
// that the following warp asked for in the round before, so its requests meet those lines while
// they wait in the miss queue, move into an MSHR or fill. The latency sweep moves each fill by
// one cycle against the others. Four rounds.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a2, SCT_ID_WARP
  sct.id a1, SCT_ID_LANE
  li a4, 0
  li a5, 0

1:
  add t0, a2, a4
  andi t0, t0, 7
  slli t0, t0, 5
  add t0, t0, a1
  slli t0, t0, 7
  slli t1, a4, 2
  add t0, t0, t1
  la s0, lines
  add s0, s0, t0
  lw a3, 0(s0)
  add a5, a5, a3
  addi a4, a4, 1
  li t0, 4
  bne a4, t0, 1b

  la s1, results
  slli t0, a0, 2
  add s1, s1, t0
  sw a5, 0(s1)
  exit

  .bss
  .align 7
lines:
  .space 256 * 128
results:
  .space 1024

  sct_fill lines, 256 * 128, 47
  sct_launch kernel, 0, 256, 32
  sct_expect_done 0, 0
