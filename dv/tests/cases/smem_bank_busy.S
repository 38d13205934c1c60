#include "sct.inc"

#ifndef BANK_WARPS
#define BANK_WARPS 8
#endif
#define BANK_TURNS 4
#define BANK_SECOND 4096

// Every warp stores and loads shared words back to back, with lane l of warp w on word 32 l + w
// of two arrays, so each instruction is a 32-way conflict on bank w and takes 32 rounds. Shared
// memory is therefore still busy with one instruction when the next ones arrive, and they must
// be refused and replayed. After a barrier each thread reads the words of the next warp.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_LANE
  sct.id a2, SCT_ID_WARP
  slli t1, a1, 7
  slli t0, a2, 2
  add t1, t1, t0
  li t2, BANK_SECOND
  add t2, t2, t1
  slli a3, a2, 16
  slli t0, a1, 8
  or a3, a3, t0
  li s1, 0
  li t0, BANK_TURNS

  // CONFLICTING STORES AND LOADS
1:
  xori a4, a3, -1
  sts.w a3, 0(t1)
  sts.w a4, 0(t2)
  lds.w a5, 0(t1)
  lds.w s0, 0(t2)
  add s1, s1, a5
  sub s1, s1, s0
  addi a3, a3, 1
  addi t0, t0, -1
  bnez t0, 1b

  // WORDS OF THE NEXT WARP
  bar.sync
  addi t0, a2, 1
  li a4, BANK_WARPS
  bne t0, a4, 2f
  li t0, 0
2:
  sub t0, t0, a2
  slli t0, t0, 2
  add t1, t1, t0
  add t2, t2, t0
  lds.w a5, 0(t1)
  lds.w s0, 0(t2)
  la t1, results
  slli t0, a0, 4
  add t1, t1, t0
  sw s1, 0(t1)
  sw a5, 4(t1)
  sw s0, 8(t1)
  exit

  .bss
  .align 7
results:
  .space 16 * 32 * BANK_WARPS

  sct_launch kernel, 0, 32 * BANK_WARPS, 32, 2 * BANK_SECOND
  sct_expect_done 0, 0
  sct_expect_apb 0x130, 1

  // RESULTS
  // A thread stores A = (w << 16) + (l << 8) + k and its complement in turn k, so each turn adds
  // A - ~A = 2 A + 1. From the next warp it reads that warp's last A and its complement.
  .set thread, 0
  .rept 32 * BANK_WARPS
  .set base, ((thread / 32) << 16) + ((thread % 32) << 8)
  .set next, ((((thread / 32) + 1) % BANK_WARPS) << 16) + ((thread % 32) << 8) + BANK_TURNS - 1
  sct_expect_word results + 16 * thread, 2 * (BANK_TURNS * base + BANK_TURNS * (BANK_TURNS - 1) / 2) + BANK_TURNS
  sct_expect_word results + 16 * thread + 4, next
  sct_expect_word results + 16 * thread + 8, ~next
  .set thread, thread + 1
  .endr
