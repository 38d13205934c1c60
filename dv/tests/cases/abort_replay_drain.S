#include "sct.inc"

// Warp 7 of CTA 0 loads a line whose beats answer SLVERR, ahead of the others. Warps 1 to 6 then
// each issue four gathers of 32 lines, so the MSHRs and the miss queue are full and most of
// these loads are refused and wait for replay, and warp 0 issues loads and stores whose address
// register sits in a bank under writebacks. The error aborts CTA 0 in the middle of this. CTA 1
// then runs the same code on the same warp slots, with warp 7 on a line without error, and must
// complete.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_CTA
  sct.id a1, SCT_ID_WARP
  sct.id a2, SCT_ID_LANE
  slli t1, a2, 2
  li t0, 7
  beq a1, t0, error
  bnez a1, gather

  // WARP 0: MEMORY INSTRUCTIONS WAITING FOR THEIR COLLECTION
  la s0, own
  slli t0, a0, 10
  add s0, s0, t0
  add s0, s0, t1
  li t0, 12
1:
  fmv.w.x f0, t0
  fmv.w.x f4, t0
  mul x4, t0, t0
  mul x12, t0, t0
  lw a3, 0(s0)
  addi a3, a3, 1
  sw a3, 128(s0)
  fmv.w.x f8, a3
  fmv.w.x f12, a3
  lw a4, 256(s0)
  sw a4, 384(s0)
  addi t0, t0, -1
  bnez t0, 1b
  exit

  // WARP 7: ONE LINE, ERRORED IN CTA 0
error:
  la s0, errored
  slli t0, a0, 7
  add s0, s0, t0
  add s0, s0, t1
  lw a3, 0(s0)
  add a3, a3, a3
  exit

  // WARPS 1 TO 6: FOUR GATHERS OF 32 LINES
gather:
  li t0, 4
2:
  addi t0, t0, -1
  bnez t0, 2b
  la s0, source
  addi t0, a1, -1
  slli t0, t0, 14
  add s0, s0, t0
  slli t0, a2, 7
  add s0, s0, t0
  add s0, s0, t1
  li t2, 4096
gather_first:
  lw a3, 0(s0)
  add s1, s0, t2
  lw a4, 0(s1)
  add s1, s1, t2
  lw a5, 0(s1)
  add s1, s1, t2
  lw x4, 0(s1)
  add a3, a3, a4
  add a3, a3, a5
  add a3, a3, x4
  la s1, results
  slli t0, a0, 10
  add s1, s1, t0
  slli t0, a1, 7
  add s1, s1, t0
  add s1, s1, t1
  sw a3, -128(s1)
  exit

  .data
  .align 7
errored:
  .set n, 0
  .rept 64
  .word 0xEE000000 + n
  .set n, n + 1
  .endr
own:
  .set n, 0
  .rept 512
  .word 0x0D000000 + n
  .set n, n + 1
  .endr

  .bss
  .align 7
source:
  .space 6 * 16384
results:
  .space 2048

  sct_fill source, 6 * 16384, 23
  sct_rderr errored, errored + 128, 2
  sct_launch kernel, 0, 256, 32
  sct_phase
  sct_launch kernel, 1, 256, 32
  sct_expect_done 0, 1, 7
  sct_expect_done 1, 0
  sct_expect_replay gather_first
  sct_expect_apb 0x124, 1
