#include "sct.inc"

// Warp 0 loads line L and starts its refill. The seven other warps then load L again and again
// with independent loads, so line requests for L reach the L1D in nearly every cycle while the
// refill is out and after it returns: one of them is decided in the cycle of the last beat and
// merges into an MSHR that frees at the end of that cycle. The latency sweep moves the last
// beat by one cycle per round. Sixteen rounds, one line each.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_LANE
  sct.id a2, SCT_ID_WARP
  la s0, lines
  slli t0, a1, 2
  add s0, s0, t0
  la s1, results
  slli t0, a0, 2
  add s1, s1, t0
  li a4, 16

1:
  bar.sync
  bnez a2, 2f

  // WARP 0: REFILL OF L
  lw a3, 0(s0)
  sw a3, 0(s1)
  j 3f

  // OTHER WARPS: A STREAM OF LOADS OF L
2:
  lw a3, 0(s0)
  lw a5, 0(s0)
  lw t0, 0(s0)
  lw t1, 0(s0)
  lw t2, 0(s0)
  lw ra, 0(s0)
  lw gp, 0(s0)
  lw tp, 0(s0)
  add a3, a3, a5
  add a3, a3, t0
  add a3, a3, t1
  add a3, a3, t2
  add a3, a3, ra
  add a3, a3, gp
  add a3, a3, tp
  lw a5, 0(s0)
  lw t0, 0(s0)
  lw t1, 0(s0)
  lw t2, 0(s0)
  lw ra, 0(s0)
  lw gp, 0(s0)
  lw tp, 0(s0)
  add a3, a3, a5
  add a3, a3, t0
  add a3, a3, t1
  add a3, a3, t2
  add a3, a3, ra
  add a3, a3, gp
  add a3, a3, tp
  sw a3, 0(s1)

3:
  addi s0, s0, 128
  li t0, 1024
  add s1, s1, t0
  addi a4, a4, -1
  bnez a4, 1b
  exit

  .bss
  .align 7
lines:
  .space 17 * 128
results:
  .space 16 * 1024

  sct_fill lines, 17 * 128, 43
  sct_launch kernel, 0, 256, 32
  sct_expect_done 0, 0
