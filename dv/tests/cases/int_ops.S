#include "sct.inc"

// Every RV32I and M operation once per thread, on operands that differ by thread.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  la s0, results
  slli t0, a0, 7
  add s0, s0, t0

  // OPERANDS
  li t1, 0x9E3779B9
  mul a1, a0, t1
  addi a2, a0, -17
  xori a3, a1, 0x5a5
  srai a4, a1, 3
  andi t2, a0, 3
  li t0, 0x80000000
  beqz t2, 1f
  li t0, -1
  addi t2, t2, -1
  beqz t2, 1f
  mv t0, x0
  addi t2, t2, -1
  beqz t2, 1f
  mv t0, a2
1:
  mv a5, t0

  // REGISTER-REGISTER
  add t0, a1, a2
  sw t0, 0(s0)
  sub t0, a1, a2
  sw t0, 4(s0)
  sll t0, a1, a0
  sw t0, 8(s0)
  slt t0, a2, a3
  sw t0, 12(s0)
  sltu t0, a2, a3
  sw t0, 16(s0)
  xor t0, a1, a3
  sw t0, 20(s0)
  srl t0, a1, a2
  sw t0, 24(s0)
  sra t0, a1, a2
  sw t0, 28(s0)
  or t0, a2, a3
  sw t0, 32(s0)
  and t0, a1, a3
  sw t0, 36(s0)

  // IMMEDIATE
  addi t0, a1, -2048
  sw t0, 40(s0)
  slti t0, a2, -5
  sw t0, 44(s0)
  sltiu t0, a2, 7
  sw t0, 48(s0)
  xori t0, a1, -1
  sw t0, 52(s0)
  ori t0, a1, 0x7f0
  sw t0, 56(s0)
  andi t0, a1, -16
  sw t0, 60(s0)
  slli t0, a1, 31
  sw t0, 64(s0)
  srli t0, a1, 13
  sw t0, 68(s0)
  srai t0, a1, 29
  sw t0, 72(s0)
  lui t0, 0xfedcb
  sw t0, 76(s0)
  auipc t0, 0x12345
  sw t0, 80(s0)

  // MULTIPLY AND DIVIDE
  mul t0, a1, a3
  sw t0, 84(s0)
  mulh t0, a1, a3
  sw t0, 88(s0)
  mulhsu t0, a4, a1
  sw t0, 92(s0)
  mulhu t0, a1, a3
  sw t0, 96(s0)
  div t0, a1, a5
  sw t0, 100(s0)
  divu t0, a1, a5
  sw t0, 104(s0)
  rem t0, a1, a5
  sw t0, 108(s0)
  remu t0, a4, a5
  sw t0, 112(s0)
  li t1, 0x80000000
  div t0, t1, a5
  sw t0, 116(s0)
  rem t0, t1, a5
  sw t0, 120(s0)

  // SUB-WORD LOADS AND STORES
  sb a1, 124(s0)
  sh a3, 126(s0)
  lb t0, 124(s0)
  lbu t1, 125(s0)
  lh t2, 126(s0)
  lhu a0, 126(s0)
  add t0, t0, t1
  add t0, t0, t2
  add t0, t0, a0
  lw t1, 124(s0)
  xor t0, t0, t1
  sw t0, 124(s0)
  exit

  .bss
  .align 7
results:
  .space 128 * 96

  sct_launch kernel, 7, 96, 32
  sct_expect_done 7, 0
  sct_spike
