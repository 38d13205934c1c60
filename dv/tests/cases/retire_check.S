#include "sct.inc"

#ifndef CTAS
#define CTAS 24
#endif

// CTAs of one warp, as many as fit. Every third CTA is a trapper: its even lanes split off and
// issue three loads and then one memory instruction on which each of them fails its check (a
// misaligned load, a misaligned store or a shared access past the CTA's zero shared bytes), so
// the LSU retires it at the check stage with no lane to access. A store and a load of the same
// word follow it. The trap moves by a few cycles from CTA to CTA and meets the writebacks of the
// three loads and of the runners' loads on the writeback port. With REFUSED the three loads
// gather 48 lines, so one of them is refused for MSHRs and the failing instruction is refused
// behind it and replayed. Runners keep four loads in flight under divergence, ten times over two
// sets of lines that miss and then hit, and after each four they store parts of a word and load
// it back, so a later access of a warp that overtook an earlier one shows in the loaded value.

.macro trap_group label, access:vararg
#ifdef REFUSED
  lw x1, 0(x3)
  lw x2, 0(t2)
  lw x4, 0(t0)
#else
  lw x1, 0(s0)
  lw x2, 64(s0)
  lw x4, 4(s0)
#endif
\label:
  \access
  sw a3, 0(s1)
  lw a5, 0(s1)
  add a5, a5, x1
  xor a5, a5, x2
  add a5, a5, x4
  sw a5, 4(s1)
  exit
.endm

  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_CTA
  sct.id a2, SCT_ID_LANE
  slli t1, a2, 2

  // result words of the CTA
  la s1, results
  slli t0, a0, 11
  add s1, s1, t0
  add s1, s1, t1

  li x3, 3
  remu t2, a0, x3
  beqz t2, trapper

  // RUNNERS
  la x4, block
  slli t0, a0, 10
  add x4, x4, t0
  add x4, x4, t1
  li x1, 10
  li x2, 0
runner_loop:
  andi t0, x1, 1
  slli t0, t0, 9
  add t2, x4, t0
  lw a3, 0(t2)
  lw a4, 128(t2)
  andi t0, a2, 1
  bnez t0, 1f
  lw a5, 256(t2)
  lw a1, 384(t2)
  j 2f
1:
  lw a1, 384(t2)
  lw a5, 256(t2)
2:
  sb a3, 0(s1)
  sh a4, 2(s1)
  lw s0, 0(s1)
  add s0, s0, a5
  sw s0, 0(s1)
  lw t2, 0(s1)
  xor x2, x2, t2
  add x2, x2, a1
  addi s1, s1, 128
  addi x1, x1, -1
  bnez x1, runner_loop
  sw x2, 0(s1)
  exit

  // TRAPPERS
trapper:
  la s0, lines
  andi t0, a0, 15
  slli t0, t0, 7
  add s0, s0, t0
  add s0, s0, t1
  lw a3, 0(s0)

  // 0 to 28 turns of delay after the fill, then the type of the failing access
  divu a1, a0, x3
  andi t0, a1, 7
  slli t0, t0, 2
  add t0, t0, a3
  sub t0, t0, a3
1:
  beqz t0, 2f
  addi t0, t0, -1
  j 1b
2:
  remu a1, a1, x3
  andi t2, a2, 1
  bnez t2, trapper_odd

  // even lanes: three loads, then nothing left to access
#ifdef REFUSED
  la x3, gathered
  andi t0, a0, 15
  slli t0, t0, 5
  add t0, t0, a2
  slli t0, t0, 7
  add x3, x3, t0
  li t0, 16 * 32 * 128
  add t2, x3, t0
  add t0, t2, t0
#endif
  addi a1, a1, -1
  beqz a1, bad_store
  addi a1, a1, -1
  beqz a1, bad_shared
  trap_group failing_load, lw a4, 1(s0)
bad_store:
  trap_group failing_store, sh a3, 1(s1)
bad_shared:
  trap_group failing_shared, lds.w a4, 64(zero)

trapper_odd:
  lw a4, 128(s0)
  sw a4, 8(s1)
  lw a5, 8(s1)
  add a5, a5, a3
  sw a5, 12(s1)
  exit

  .data
  .align 7
lines:
  .space 17 * 128
block:
  .space CTAS * 1024
results:
  .space CTAS * 2048
#ifdef REFUSED
gathered:
  .space 3 * 16 * 32 * 128
#endif

  sct_fill lines, 17 * 128, 801
  sct_fill block, CTAS * 1024, 802
  sct_fill results, CTAS * 2048, 803
#ifdef REFUSED
  sct_fill gathered, 3 * 16 * 32 * 128, 804
#endif

  .set cta, 0
  .rept CTAS
  sct_launch kernel, cta, 32, 32
  .if cta % 3
  sct_expect_done cta, 0
  .elseif ((cta / 3) % 3) == 0
  sct_expect_done cta, 1, 5
  .elseif ((cta / 3) % 3) == 1
  sct_expect_done cta, 1, 6
  .else
  sct_expect_done cta, 1, 10
  .endif
  .set cta, cta + 1
  .endr
#ifdef REFUSED
  sct_expect_replay failing_load
  sct_expect_replay failing_store
  sct_expect_replay failing_shared
  sct_expect_apb 0x15C, 1
#endif
