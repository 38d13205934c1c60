#include "sct.inc"

#ifndef WARPS
#define WARPS 8
#endif
#ifndef SPAN
#define SPAN 2
#endif
#ifndef SWEEP
#define SWEEP 33
#endif
#ifndef DELAY
#define DELAY 6
#endif
#ifndef SPIN
#define SPIN 16
#endif
#ifndef LOCAL_SHIFT
#define LOCAL_SHIFT 0
#endif

.macro spin_bank first, second, third
1:
  addi \first, \first, 1
  addi \second, \second, 3
  addi \third, \third, 5
  addi t0, t0, -1
  bnez t0, 1b
  j wait
.endm

// Every warp loads the same SPAN lines of its CTA, four times on Small (two lines per load) and
// twice on Large (one line), so that the 64 entries of the pending-request table fill with
// requests merged into SPAN MSHRs. Warp 0 then loads line B after a fixed delay, while the other
// warps write, from the ALU, the register bank of warp 0's first fill writeback. The test line
// sweeps the read latency over 31 cycles, so that warp 0's load issues from about 15 cycles
// before the last refill of its CTA to about 15 cycles after it. Every warp then waits at a CTA
// barrier for warp 0, so a load that is never woken hangs the CTA. CTAs run one at a time.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_CTA
  sct.id a2, SCT_ID_WARP
  sct.id a3, SCT_ID_LANE

  // addresses of lines A and B
  la s0, lines
  slli t0, a0, 8
  add s0, s0, t0
  slli t1, a3, SPAN + 1
  add s0, s0, t1
  la s1, line_b
  slli t0, a0, 7
  add s1, s1, t0
  slli t1, a3, 2
  add s1, s1, t1
  bar.sync

  // f3, f7, f11 and f15 share a bank with x3, x7, x11 and x15
  flw f3, 0(s0)
  flw f7, 0(s0)
#if SPAN == 2
  flw f11, 0(s0)
  flw f15, 0(s0)
#endif
  bnez a2, spin

  // WARP 0: LINE B AFTER A FIXED DELAY
  li t0, DELAY
1:
  addi t0, t0, -1
  bnez t0, 1b
load_b:
  lw a4, 0(s1)
  la s1, results
  slli t0, a0, 7
  add s1, s1, t0
  slli t1, a3, 2
  add s1, s1, t1
  fmv.x.w t1, f3
  add a4, a4, t1
  fmv.x.w t1, f7
  add a4, a4, t1
  sw a4, 0(s1)
  j wait

  // OTHER WARPS: WRITEBACKS TO THE BANK OF THE FILL
  // Register n of local warp l sits in bank (n + l) mod 4, so each warp picks the set that lands
  // in bank 3 with warp 0's f3, the first request the fill buffer writes back.
spin:
  srli t1, a2, LOCAL_SHIFT
  andi t1, t1, 3
  li t0, SPIN
  beqz t1, spin_0
  addi t1, t1, -1
  beqz t1, spin_1
  addi t1, t1, -1
  beqz t1, spin_2
  spin_bank x4, x8, x12
spin_0:
  spin_bank x3, x7, x11
spin_1:
  spin_bank x2, x10, x14
spin_2:
  spin_bank x1, x9, x13

wait:
  bar.sync
  exit

  .data
  .align 7
lines:
  .space SWEEP * 256
line_b:
  .space SWEEP * 128
results:
  .space SWEEP * 128

  sct_fill lines, SWEEP * 256, 61
  sct_fill line_b, SWEEP * 128, 62
  sct_launch kernel, 0, WARPS * 32, 32
  sct_expect_done 0, 0
  .set cta, 1
  .rept SWEEP - 1
  sct_phase
  sct_launch kernel, cta, WARPS * 32, 32
  sct_expect_done cta, 0
  .set cta, cta + 1
  .endr
