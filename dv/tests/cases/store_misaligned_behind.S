#include "sct.inc"

// Warps 1 to 7 gather one line per lane, which fills the MSHRs and the miss queue for hundreds
// of cycles. Warp 0 then loads a line of its own, which is refused for an MSHR, and at once
// stores with lanes 3 and 9 one halfword off, so that the store is refused behind the load before
// it records its misaligned lanes. The replayed store must trap with cause 6 on lanes 3 and 9
// alone and write every other lane. With STORE_FIRST, warp 1 instead keeps a miss open on the
// line of the first store, which has lane 3 misaligned and is refused for order, and the store
// behind it has lane 9 misaligned. The report must carry the first store with lane 3 alone.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a1, SCT_ID_WARP
  sct.id a2, SCT_ID_LANE
  slli t1, a2, 2
#ifdef STORE_FIRST
  li t0, 1
  beq a1, t0, miss
  bnez a1, done
#else
  beqz a1, warp0

  // WARPS 1 TO 7: ONE GATHER OF 32 LINES
  la s0, source
  addi t0, a1, -1
  slli t0, t0, 12
  add s0, s0, t0
  slli t0, a2, 7
  add s0, s0, t0
  lw a3, 0(s0)
  add a3, a3, a3
  exit
#endif

  // WARP 0
warp0:
#ifdef STORE_FIRST
  li t0, 31
  beq a2, t0, done
#endif
  la s0, line
  add s0, s0, t1
  la s1, target
  add s1, s1, t1

  // lanes 3 and 9 one halfword further, without a branch
  addi t2, a2, -3
  seqz t2, t2
  slli t2, t2, 1
#ifdef STORE_FIRST
  add s0, s0, t2
#else
  add s1, s1, t2
#endif
  addi t0, a2, -9
  seqz t0, t0
  slli t0, t0, 1
  add s1, s1, t0
  li a4, 0x5A000000
  add a4, a4, a2
#ifdef STORE_FIRST
  li t0, 8
#else
  li t0, 4
#endif
1:
  addi t0, t0, -1
  bnez t0, 1b

#ifdef STORE_FIRST
refused:
  sw a4, 0(s0)
behind_store:
  sw a2, 0(s1)
#else
refused:
  lw a3, 0(s0)
behind_store:
  sw a4, 0(s1)
  add a3, a3, a3
#endif
done:
  exit

#ifdef STORE_FIRST
  // WARP 1: THE MISS ON THE FIRST STORE'S LINE
miss:
  la s0, line
  lw a3, 124(s0)
  add a3, a3, a3
  exit
#endif

  // The store behind the first one with STORE_FIRST writes each lane's index, which its line
  // already holds, because it may or may not reach memory after the abort.
  .data
  .align 7
line:
  .set n, 0
  .rept 32
  .word 0x33000000 + n
  .set n, n + 1
  .endr
target:
  .set n, 0
  .rept 32
#ifdef STORE_FIRST
  .word n
#else
  .word 0x0C000000 + n
#endif
  .set n, n + 1
  .endr

#ifndef STORE_FIRST
  .bss
  .align 7
source:
  .space 7 * 4096

  sct_fill source, 7 * 4096, 31
  sct_launch kernel, 0, 256, 32
  sct_expect_done 0, 1, 6
  sct_expect_word target, 0x5A000000
  sct_expect_word target + 12, 0x0C000003
  sct_expect_word target + 36, 0x0C000009
  sct_expect_word target + 124, 0x5A00001F
  sct_expect_replay refused
  sct_expect_apb 0x124, 1
#else
  sct_launch kernel, 0, 64, 32
  sct_expect_done 0, 1, 6
  sct_expect_word line, 0x5A000000
  sct_expect_word line + 12, 0x33000003
  sct_expect_word line + 120, 0x5A00001E
  sct_expect_word line + 124, 0x3300001F
  sct_expect_replay refused
  sct_expect_apb 0x12C, 1
#endif
// Only warp 0 has a second memory instruction, so only its refusals can be behind.
  sct_expect_replay behind_store
  sct_expect_apb 0x15C, 1
