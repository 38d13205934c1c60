#include "sct.inc"

// Every lane copies one word from its own line, so each warp instruction asks for 32 lines and
// the eight warps keep all 32 MSHRs and the miss queue full at a read latency of 128. A freed
// MSHR is then wanted in one cycle by the queue head and by new misses. Every loaded value is
// compared with the reference model and every copied word with its final memory. Eight rounds.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  la s0, source
  slli t0, a0, 7
  add s0, s0, t0
  la s1, target
  slli t0, a0, 2
  add s1, s1, t0
  li a4, 8
  li t1, 256 * 128

1:
  lw a3, 0(s0)
  sw a3, 0(s1)
  add s0, s0, t1
  addi s1, s1, 1024
  addi a4, a4, -1
  bnez a4, 1b
  exit

  .bss
  .align 7
source:
  .space 8 * 256 * 128
target:
  .space 8 * 1024

  sct_fill source, 8 * 256 * 128, 53
  sct_launch kernel, 0, 256, 32
  sct_expect_done 0, 0
