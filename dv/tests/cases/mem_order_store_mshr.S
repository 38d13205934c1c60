#include "sct.inc"

// Warp 1 loads word 31 of a line, whose refill takes hundreds of cycles. Lanes 0 to 30 of warp 0
// then store to words 0 to 30 of that line, which is refused while the other warp's MSHR is
// open, and at once load the same words back. Each lane must read its own store. Writebacks to
// the bank of the load's address register delay its collection. With BEHIND, the writebacks come
// before the store, and the load follows it at once, so that it is refused behind the store.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a1, SCT_ID_WARP
  sct.id a2, SCT_ID_LANE
  la s0, line
  li t0, 1
  beq a1, t0, miss
  bnez a1, done

  // WARP 0, LANES 0 TO 30
  li t0, 31
  beq a2, t0, done
  slli t1, a2, 2
  add s0, s0, t1
  li a4, 0x71000000
  add a4, a4, a2
  li t0, 8
1:
  addi t0, t0, -1
  bnez t0, 1b
#ifdef BEHIND
  mul x4, a4, a4
  mul x12, a4, a2
  fmv.w.x f0, a4
  fmv.w.x f4, a2
  fmv.w.x f8, a4
#endif
refused_store:
  sw a4, 0(s0)

#ifndef BEHIND
  // s0 sits in bank 0 of warp 0
  mul x4, a4, a4
  mul x12, a4, a2
  fmv.w.x f0, a4
  fmv.w.x f4, a2
  fmv.w.x f8, a4
#endif
behind_load:
  lw a5, 0(s0)
  la s1, results
  add s1, s1, t1
  sw a5, 0(s1)
  exit

  // WARP 1: THE MISS
miss:
  lw a3, 124(s0)
  add a3, a3, a3
done:
  exit

  .data
  .align 7
line:
  .set n, 0
  .rept 32
  .word 0x33000000 + n
  .set n, n + 1
  .endr
results:
  .space 128

  sct_launch kernel, 0, 64, 32
  sct_expect_done 0, 0
  sct_expect_word results, 0x71000000
  sct_expect_word results + 120, 0x7100001E
  sct_expect_replay refused_store
  sct_expect_apb 0x12C, 1
#ifdef BEHIND
  sct_expect_replay behind_load
  sct_expect_apb 0x15C, 1
#endif
