#include "sct.inc"

// Every RV32A operation on global words, and an LR/SC increment loop that all threads run on
// one word, so that most SCs fail and retry.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_LANE
  la s0, words
  andi t0, a1, 7
  slli t0, t0, 2
  add s0, s0, t0
  li t1, 0x9E3779B9
  mul a2, a0, t1
  srai a3, a2, 7

  amoadd.w t0, a2, (s0)
  mv a4, t0
  amoswap.w t0, a3, (s0)
  xor a4, a4, t0
  amoxor.w t0, a2, (s0)
  add a4, a4, t0
  amoand.w.aq t0, a3, (s0)
  xor a4, a4, t0
  amoor.w.rl t0, a2, (s0)
  add a4, a4, t0
  amomin.w t0, a3, (s0)
  xor a4, a4, t0
  amomax.w t0, a2, (s0)
  add a4, a4, t0
  amominu.w t0, a3, (s0)
  xor a4, a4, t0
  amomaxu.w.aqrl t0, a2, (s0)
  add a4, a4, t0
  la s1, results
  slli t0, a0, 2
  add s1, s1, t0
  sw a4, 0(s1)

  // LR/SC INCREMENT
  la s0, counter
1:
  lr.w t0, (s0)
  addi t0, t0, 1
  sc.w t1, t0, (s0)
  bnez t1, 1b
  sw t0, 256(s1)
  exit

  .data
  .align 7
words:
  .word 1, -1, 0x7FFFFFFF, 0x80000000, 0x12345678, 0, 0x0F0F0F0F, 99
  .align 7
counter:
  .word 0

  .bss
  .align 7
results:
  .space 512

  sct_racy words, words + 32
  sct_launch kernel, 0, 64, 32
  sct_expect_done 0, 0
  sct_expect_word counter, 64
