#include "sct.inc"

#ifndef ECALL_WARP
#define ECALL_WARP 1
#endif
#ifndef LOOP
#define LOOP 8
#endif
#define STEPS 20
#define SWEEP 36

// Warp 2 first caches line 0 of a block. After the barrier it loads with lanes 0 to 15 in line 0,
// lanes 16 to 30 in line 1, which misses, and lane 31 one byte into line 1, as in trap_pair_split.
// The load writes back twice and reports its misaligned lane when its last writeback is offered,
// a cycle before the collector takes it. Warp ECALL_WARP runs a delay loop and then up to 20 ALU
// instructions before an ECALL, one fewer every three CTAs (the launch parameter is the entry
// into the run). The read latency sweep moves the refill by 0 to 2 cycles from one CTA to the
// next, so over CTAs 0 to 35, which run one at a time, the ECALL is reported in each cycle around
// warp 2's report and retirement. The harness decides the first trap of each CTA by retirement.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_CTA
  sct.id a1, SCT_ID_WARP
  sct.id a2, SCT_ID_LANE
  la s0, block
  slli t0, a0, 8
  add s0, s0, t0
  slli t1, a2, 2
  add s0, s0, t1
  li t0, 2
  beq a1, t0, early
  li t0, ECALL_WARP
  beq a1, t0, trapper
  exit

  // WARP 2: THE SPLIT LOAD
early:
  lw a4, 0(s0)
  add a4, a4, a4
  srli t1, a2, 4
  slli t1, t1, 6
  add s0, s0, t1
  addi t0, a2, 1
  srli t0, t0, 5
  add s0, s0, t0
  bar.sync
  lw a5, 0(s0)
  add a5, a5, a5
  exit

  // WARP ECALL_WARP: DELAY, THEN THE RUN OF ALU INSTRUCTIONS
trapper:
  sct.id t2, SCT_ID_PARAM
  la t0, run
  add t2, t2, t0
  bar.sync
  li t0, LOOP
1:
  addi t0, t0, -1
  bnez t0, 1b
  jalr zero, 0(t2)
run:
  .rept STEPS / 4
  addi x1, zero, 1
  addi x2, zero, 2
  addi x3, zero, 3
  addi x4, zero, 4
  .endr
  ecall

  .data
  .align 7
block:
  .set n, 0
  .rept SWEEP * 64
  .word 0x2A000000 + n
  .set n, n + 1
  .endr

  sct_launch kernel, 0, 128, 32, 0, 0
  .set cta, 1
  .rept SWEEP - 1
  sct_phase
  sct_launch kernel, cta, 128, 32, 0, (cta / 3) * 4
  .set cta, cta + 1
  .endr
