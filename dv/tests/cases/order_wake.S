#include "sct.inc"

// Both warps load a word of one line and store to that line in the next instruction. The store
// does not use the loaded value, so it reaches the L1D while the refill is out (read latency 128)
// and is refused for order, and both warps then wait on the one MSHR. The free of that MSHR must
// wake both of them. Loads take words 16 to 31 and stores bytes 0 to 63, so no load meets another
// thread's store. Four lines, one after the other.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_LANE
  la s0, lines
  andi t0, a1, 15
  slli t0, t0, 2
  add t1, s0, t0
  addi t1, t1, 64
  add t2, s0, a0
  li a4, 4
  li a5, 0

  // LOAD, THEN STORE TO THE SAME LINE
1:
  lw a2, 0(t1)
  sb a0, 0(t2)
  add a5, a5, a2
  addi t1, t1, 128
  addi t2, t2, 128
  addi a4, a4, -1
  bnez a4, 1b

  la s1, results
  slli t0, a0, 2
  add s1, s1, t0
  sw a5, 0(s1)
  exit

  .bss
  .align 7
lines:
  .space 4 * 128
results:
  .space 256

  sct_fill lines, 4 * 128, 21
  sct_launch kernel, 0, 64, 32
  sct_expect_done 0, 0
