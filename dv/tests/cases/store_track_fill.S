#include "sct.inc"

#define WARPS 8
#define STORES 24

// Every warp stores one byte a lane to 24 lines of its own, one beat a line, so the 192 lines
// fill the 48-entry write tracker four times over at a write latency of 600 cycles. A tracker
// that keeps all its entries in use after the first fill turns in about 650 cycles (the latency
// and 48 one-beat bursts), so four turns, one for the launch and the first fill and one spare
// give the bound of 3,900 cycles on CYCLES. A tracker that loses its entries to waiters would
// take one write latency for each of the 144 lines after the first fill.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id t2, SCT_ID_WARP
  sct.id a2, SCT_ID_LANE

  // line base of the warp
  la s0, lines
  li t0, STORES * 128
  mul t0, t0, t2
  add s0, s0, t0
  add s0, s0, a2

  // values
  li t0, 0x9E3779B1
  addi a3, a0, 1
  mul a3, a3, t0

  // LINE STORES
  li t1, STORES
1:
  sb a3, 0(s0)
  addi a3, a3, 1
  addi s0, s0, 128
  addi t1, t1, -1
  bnez t1, 1b

  exit

  .data
  .align 7
lines:
  .space WARPS * STORES * 128

  sct_fill lines, WARPS * STORES * 128, 821
  sct_launch kernel, 0, WARPS * 32, 32
  sct_expect_done 0, 0
  sct_expect_apb 0x128, 1
  sct_expect_apb 0x100, 1, 3900
