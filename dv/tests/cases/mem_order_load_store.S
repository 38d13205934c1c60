#include "sct.inc"

// Warps 1 to 7 gather two lines per lane, which keeps every MSHR and the miss queue full. Every
// lane of warp 0 then loads word i of line i mod 4 of its own block, so the load is refused with
// lanes left, and stores a new value to the same word. Each lane must read the old value, and
// memory must end with the stored one. With BEHIND, the store must also be refused behind the
// load.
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
  // WARP 0
  la s0, block
  andi t1, a2, 3
  slli t1, t1, 7
  add s0, s0, t1
  slli t1, a2, 2
  add s0, s0, t1
  li a4, 0x6C000000
  add a4, a4, a2
#ifdef BEHIND
  li t0, 4
#else
  li t0, 24
#endif
1:
  addi t0, t0, -1
  bnez t0, 1b
refused_load:
  lw a3, 0(s0)
behind_store:
  sw a4, 0(s0)
  la s1, results
  add s1, s1, t1
  sw a3, 0(s1)
  exit

  .data
  .align 7
block:
  .set n, 0
  .rept 128
  .word 0x4B000000 + n
  .set n, n + 1
  .endr
results:
  .space 128

  .bss
  .align 7
source:
  .space 7 * 8192

  sct_fill source, 7 * 8192, 22
  sct_launch kernel, 0, 256, 32
  sct_expect_done 0, 0
  sct_expect_word results, 0x4B000000
  sct_expect_word results + 4, 0x4B000021
  sct_expect_word block, 0x6C000000
  sct_expect_word block + 128 + 4, 0x6C000001
  sct_expect_replay refused_load
  sct_expect_apb 0x124, 1
// Only warp 0 has a second memory instruction, so only its refusals can be behind.
#ifdef BEHIND
  sct_expect_replay behind_store
  sct_expect_apb 0x15C, 1
#endif
