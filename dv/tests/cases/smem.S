#include "sct.inc"

// Shared memory: a 32-way bank conflict, a broadcast, 32 lanes adding to one word, every shared
// atomic, sub-word accesses and several lanes storing to one word.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_LANE
  sct.id t0, SCT_ID_WARP
  slli s0, t0, 12
  la s1, results
  slli t1, a0, 2
  add s1, s1, t1

  // 32-WAY CONFLICT: lane i uses word 32 * i, all in bank 0
  slli t1, a1, 7
  add t1, t1, s0
  addi t2, a0, 1000
  sts.w t2, 0(t1)
  lds.w a2, 0(t1)
  sw a2, 0(s1)

  // BROADCAST
  bnez a1, 1f
  li t2, 0x12345678
  sts.w t2, 4(s0)
1:
  lds.w a2, 4(s0)
  sw a2, 256(s1)

  // 32 LANES ADD TO ONE WORD
  sts.w x0, 8(s0)
  addi t2, a1, 1
  addi t1, s0, 8
  amos.add a2, t2, t1
  sw a2, 512(s1)

  // EVERY SHARED ATOMIC ON ONE WORD PER LANE PAIR
  srli t1, a1, 1
  slli t1, t1, 2
  addi t1, t1, 64
  add t1, t1, s0
  li t2, 0x0F0F0F0F
  sts.w t2, 0(t1)
  li t2, 0x8000FFFF
  mul t2, t2, a1
  amos.swap a2, t2, t1
  amos.xor a3, t2, t1
  amos.and a4, t2, t1
  amos.or a5, t2, t1
  add a2, a2, a3
  add a2, a2, a4
  add a2, a2, a5
  amos.min a3, a1, t1
  amos.max a4, t2, t1
  amos.minu a5, t2, t1
  add a2, a2, a3
  add a2, a2, a4
  add a2, a2, a5
  amos.maxu a3, a0, t1
  add a2, a2, a3
  lds.w a3, 0(t1)
  add a2, a2, a3
  sw a2, 768(s1)

  // SUB-WORD ACCESSES AND LANES STORING TO ONE WORD
  addi t1, s0, 256
  andi t2, a1, 3
  add t1, t1, t2
  sts.b a0, 0(t1)
  addi t1, s0, 272
  andi t2, a1, 1
  slli t2, t2, 1
  add t1, t1, t2
  li t2, 0xFFFF8000
  or t2, t2, a0
  sts.h t2, 0(t1)
  addi t1, s0, 256
  lds.w a2, 0(t1)
  lds.b a3, 1(t1)
  lds.bu a4, 3(t1)
  lds.h a5, 16(t1)
  add a2, a2, a3
  add a2, a2, a4
  add a2, a2, a5
  lds.hu a3, 18(t1)
  add a2, a2, a3
  sw a2, 1024(s1)
  exit

  .bss
  .align 7
results:
  .space 4096

  sct_launch kernel, 0, 64, 32, 8192
  sct_expect_done 0, 0
