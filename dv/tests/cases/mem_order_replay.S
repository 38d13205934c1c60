#include "sct.inc"

// Warps 1 to 7 gather two lines per lane, which keeps every MSHR and the miss queue full for
// thousands of cycles. Lane 0 of warp 0 then loads a word of its own line, which is refused and
// replayed, stores to the word and loads it again. Writebacks to the bank of the second load's
// address register come just before it, so that its collection waits while the refused load
// replays. The first load must return the old value and the second the stored one. With BEHIND,
// the writebacks come first and the three instructions issue back to back, so that the store is
// refused behind the load.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a1, SCT_ID_WARP
  sct.id a2, SCT_ID_LANE
  beqz a1, warp0

  // WARPS 1 TO 7: TWO GATHERS OF 32 LINES
  la s0, source
  addi t0, a1, -1
  slli t0, t0, 13
  add s0, s0, t0
  slli t1, a2, 7
  add s0, s0, t1
  lw a3, 0(s0)
#ifndef BEHIND
  li t2, 4096
  add s0, s0, t2
  lw a4, 4(s0)
  add a3, a3, a4
#endif
  exit

warp0:
  bnez a2, done

  // WARP 0, LANE 0
  la s0, word
  li a4, 0x5A5A0001
#ifdef BEHIND
  li t0, 4
#else
  li t0, 24
#endif
1:
  addi t0, t0, -1
  bnez t0, 1b
#ifdef BEHIND
  mul x4, a4, a4
  mul x12, a4, a3
  fmv.w.x f0, a4
  fmv.w.x f4, a3
  fmv.w.x f8, a4
  fmv.w.x f12, a3
#endif
refused_load:
  lw a3, 0(s0)
behind_store:
  sw a4, 0(s0)

#ifndef BEHIND
  // s0 sits in bank 0 of warp 0, with x4, x12 and f0, f4, f8, f12
  mul x4, a4, a4
  mul x12, a4, a3
  fmv.w.x f0, a4
  fmv.w.x f4, a3
  fmv.w.x f8, a4
  fmv.w.x f12, a3
#endif
  lw a5, 0(s0)
  la s1, results
  sw a3, 0(s1)
  sw a5, 4(s1)
done:
  exit

  .data
  .align 7
word:
  .word 0x0BADF00D
  .align 7
results:
  .space 128

  .bss
  .align 7
source:
  .space 7 * 8192

  sct_fill source, 7 * 8192, 21
  sct_launch kernel, 0, 256, 32
  sct_expect_done 0, 0
  sct_expect_word results, 0x0BADF00D
  sct_expect_word results + 4, 0x5A5A0001
  sct_expect_word word, 0x5A5A0001
  sct_expect_replay refused_load
  sct_expect_apb 0x124, 1
// Only warp 0 has a second memory instruction, so only its refusals can be behind.
#ifdef BEHIND
  sct_expect_replay behind_store
  sct_expect_apb 0x15C, 1
#endif
