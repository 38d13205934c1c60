#include "sct.inc"

// Pairs of CTAs store one line per instruction against a long write latency. The odd CTA of a
// pair fills the write tracker with the first half of its stores, the stores of the even CTA are
// then refused for it, and the second half of the odd CTA is refused after them, so waiters of
// both CTAs are woken one by one as the write responses come back. Warp 0 of the even CTA counts
// down the launch parameter and takes an ECALL, so the abort falls at a different point of the
// wake-ups in every pair. The first store of warp 1 of the even CTA goes to a line that warp 0 of
// the odd CTA loads once that store is refused, so the woken replay of the store can be refused
// again for order before the abort drops it. Every odd CTA must complete.

#ifndef WAKE_WARPS
#define WAKE_WARPS 4
#endif
#define WAKE_PAIRS 8
#define WAKE_LINES 32
#ifndef WAKE_STORE_DELAY
#define WAKE_STORE_DELAY 9
#endif
#define WAKE_SECOND_DELAY 4

// STORES TO THE WARP'S OWN LINES
.macro own_stores count
  .set k, 0
  .rept \count
  sw a5, k * 128(s0)
  .set k, k + 1
  .endr
.endm

.macro count_down reg, iterations
  li \reg, \iterations
1:
  addi \reg, \reg, -1
  bnez \reg, 1b
.endm

  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_LANE
  sct.id a2, SCT_ID_WARP
  sct.id a3, SCT_ID_CTA
  slli a5, a3, 16
  add a5, a5, a0

  // own lines
  la s0, lines
  li t0, WAKE_WARPS
  mul t0, a3, t0
  add t0, t0, a2
  li t2, WAKE_LINES * 128
  mul t0, t0, t2
  add s0, s0, t0
  slli t1, a1, 2
  add s0, s0, t1

  // line shared by the pair
  srli t0, a3, 1
  slli t0, t0, 7
  la s1, shared
  add s1, s1, t0

  andi t0, a3, 1
  bnez t0, complete
  beqz a2, trapper

  // EVEN CTA, STORING WARPS
  // Warp 1 writes bytes 0 to 31 of the shared line first.
  count_down a4, WAKE_STORE_DELAY
  li t0, 1
  bne a2, t0, 2f
  add s1, s1, a1
shared_store:
  sb a5, 0(s1)
2:
  own_stores WAKE_LINES / 2
  exit

  // EVEN CTA, WARP 0
  // The parameter holds the loop count above bit 4 and, in bits 4:0, the number of single
  // instructions to run after the loop, which sets the trap cycle more finely than a loop turn.
trapper:
  sct.id a4, SCT_ID_PARAM
  srli t0, a4, 5
1:
  addi t0, t0, -1
  bnez t0, 1b
  andi a4, a4, 31
  slli a4, a4, 2
  la t0, trap
  sub t0, t0, a4
  jr t0
  .rept 31
  addi t1, t1, 1
  .endr
trap:
  ecall
  exit

  // ODD CTA
  // Warps 1 and up fill the write tracker with the first half of their lines.
complete:
  beqz a2, 3f
  own_stores WAKE_LINES / 2
  count_down a4, WAKE_SECOND_DELAY
  j 4f

  // Warp 0 counts down the launch parameter and loads words 24 to 31 of the shared line, which
  // the even CTA never writes.
3:
  sct.id a4, SCT_ID_PARAM
1:
  addi a4, a4, -1
  bnez a4, 1b
  andi t0, a1, 7
  slli t0, t0, 2
  add t0, s1, t0
  lw a4, 96(t0)
  la t0, results
  srli t2, a3, 1
  slli t2, t2, 7
  add t0, t0, t2
  add t0, t0, t1
  sw a4, 0(t0)

  // second half
4:
  li t0, WAKE_LINES / 2 * 128
  add s0, s0, t0
  own_stores WAKE_LINES / 2
  exit

  .data
  .align 7
shared:
  .set n, 0
  .rept WAKE_PAIRS * 32
  .word 0x5A000000 + n
  .set n, n + 1
  .endr

  .bss
  .align 7
lines:
  .space 2 * WAKE_PAIRS * WAKE_WARPS * WAKE_LINES * 128
results:
  .space WAKE_PAIRS * 128

// One pair per phase. The launch parameter holds the trap delay of the even CTA and the load
// delay of the odd one.
.macro wake_pair pair, trap_delay, load_delay
  sct_launch kernel, 2 * \pair, WAKE_WARPS * 32, 32, 0, \trap_delay
  sct_launch kernel, 2 * \pair + 1, WAKE_WARPS * 32, 32, 0, \load_delay
  sct_expect_done 2 * \pair, 1, 11
  sct_expect_done 2 * \pair + 1, 0
.endm

  wake_pair 0, 31 * 32, 12
  sct_phase
  wake_pair 1, 32 * 32, 10
  sct_phase
  wake_pair 2, 32 * 32 + 8, 12
  sct_phase
  wake_pair 3, 33 * 32, 14
  sct_phase
  wake_pair 4, 33 * 32 + 4, 12
  sct_phase
  wake_pair 5, 33 * 32 + 8, 10
  sct_phase
  wake_pair 6, 34 * 32, 12
  sct_phase
  wake_pair 7, 37 * 32, 14

// REFUSALS THAT MUST HAVE HAPPENED
// Record 17 asks for at least one replay of the instruction at a PC, and record 18 for an APB
// register within a range at the end of the run (REPLAY_WTRACK at 0x128, REPLAY_ORDER at 0x12C).
  sct_cfg 18, 0x128, 1, 0xFFFFFFFF
#ifndef WAKE_SHARED_ACCEPTED
  sct_cfg 17, shared_store, 1
  sct_cfg 18, 0x12C, 1, 0xFFFFFFFF
#endif
