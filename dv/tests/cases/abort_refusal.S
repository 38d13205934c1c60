#include "sct.inc"

#define SWEEP 32
#ifndef LOOP
#define LOOP 18
#endif
#ifndef PAD
#define PAD 0
#endif

// CTAs 0 to 31 run one at a time. Warp 0 loads a trigger word, and its next four loads take
// their addresses from it, so they issue back to back when the trigger's refill returns. Warps 2
// to 7 wait and then gather 32 lines each, which keeps the MSHRs and the miss queue full at that
// time, so the first of the four is refused for an MSHR and the others behind it. The first one
// also has lane 31 misaligned, except in the last CTA. Warp 1 traps with ECALL after a fixed
// delay of LOOP iterations and PAD dependent ALU instructions, set per build. The test line
// varies the read latency by up to 16 cycles, so that in some CTAs the abort comes between the
// issue of warp 0's loads and the arrival of their refusals, which are then dropped on arrival.
// CTA 32 has no ECALL and must complete on the same slots.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_CTA
  sct.id a1, SCT_ID_WARP
  sct.id a2, SCT_ID_LANE
  slli t1, a2, 2
  li t0, 1
  beq a1, t0, trapper
  bnez a1, gather

  // WARP 0: THE TRIGGER, THEN FOUR LOADS
  la s0, own
  slli t0, a0, 9
  add s0, s0, t0
  add s0, s0, t1
  la s1, trigger
  slli t0, a0, 7
  add s1, s1, t0
  add s1, s1, t1

  // lane 31 of the first load one byte off, except in the last CTA
  addi t0, a2, -31
  seqz t0, t0
  addi x4, a0, -SWEEP
  snez x4, x4
  and x4, x4, t0
  add x4, x4, s0
  bar.sync
  lw t2, 0(s1)
  add s0, s0, t2
  add x4, x4, t2
first_load:
  lw a3, 0(x4)
  lw a4, 128(s0)
  lw a5, 256(s0)
  lw s1, 384(s0)
  add a3, a3, a4
  add a3, a3, a5
  add a3, a3, s1
  exit

  // WARP 1: ECALL AFTER A FIXED DELAY
trapper:
  bar.sync
  li t0, LOOP
1:
  addi t0, t0, -1
  bnez t0, 1b
  .rept PAD
  addi x1, x1, 1
  .endr
  li t0, SWEEP
  beq a0, t0, done
  ecall
done:
  exit

  // WARPS 2 TO 7: ONE GATHER OF 32 LINES AFTER A DELAY
gather:
  la s0, source
  li t0, 6 * 4096
  mul t0, t0, a0
  add s0, s0, t0
  addi t0, a1, -2
  slli t0, t0, 12
  add s0, s0, t0
  slli t0, a2, 7
  add s0, s0, t0
  bar.sync
  li t0, 10
2:
  addi t0, t0, -1
  bnez t0, 2b
gather_load:
  lw a3, 0(s0)
  add a3, a3, a3
  exit

  .bss
  .align 7
trigger:
  .space (SWEEP + 1) * 128
own:
  .space (SWEEP + 1) * 512
source:
  .space (SWEEP + 1) * 6 * 4096

  sct_launch kernel, 0, 256, 32
  sct_expect_done 0, 1, 11
  .set cta, 1
  .rept SWEEP - 1
  sct_phase
  sct_launch kernel, cta, 256, 32
  sct_expect_done cta, 1, 11
  .set cta, cta + 1
  .endr
  sct_phase
  sct_launch kernel, SWEEP, 256, 32
  sct_expect_done SWEEP, 0
  sct_expect_replay gather_load
  sct_expect_replay first_load
  sct_expect_apb 0x124, 1
  sct_expect_apb 0x15C, 1
