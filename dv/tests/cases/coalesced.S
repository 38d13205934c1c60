#include "sct.inc"

// Coalesced, strided and scattered loads and stores, sub-word accesses and a load that uses its own result.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  la s0, source
  la s1, results

  // COALESCED
  slli t0, a0, 2
  add t1, s0, t0
  lw a1, 0(t1)
  add t2, s1, t0
  addi a1, a1, 1
  sw a1, 0(t2)

  // STRIDE OF ONE LINE PER LANE
  slli t0, a0, 7
  add t1, s0, t0
  lw a2, 4(t1)
  lh a3, 6(t1)
  lbu a4, 9(t1)
  slli t0, a0, 2
  add t2, s1, t0
  li t0, 1024
  add t2, t2, t0
  sw a2, 0(t2)
  sh a3, 1024(t2)
  sb a4, 2047(t2)

  // SCATTERED BY A HASH OF THE THREAD INDEX
  li t0, 0x9E3779B9
  mul t0, a0, t0
  srli t0, t0, 20
  andi t0, t0, 0x3FC
  add t1, s0, t0
  lw a5, 0(t1)
  slli t0, a0, 2
  add t2, s1, t0
  li t0, 4096
  add t2, t2, t0
  sw a5, 0(t2)

  // POINTER CHASE: the load overwrites its own address register
  la t0, chain
  slli t1, a0, 2
  add s2, t0, t1
  lw s2, 0(s2)
  lw s2, 0(s2)
  slli t0, a0, 2
  add t2, s1, t0
  li t0, 5120
  add t2, t2, t0
  sw s2, 0(t2)
  exit

  .data
  .align 7
source:
  .set n, 0
  .rept 4096
  .word (n * 0x01000193 + 0x811C9DC5) & 0xFFFFFFFF
  .set n, n + 1
  .endr
chain:
  .set n, 0
  .rept 96
  .word chain + 4 * ((n * 37 + 11) % 96)
  .set n, n + 1
  .endr

  .bss
  .align 7
results:
  .space 8192

  sct_launch kernel, 2, 96, 64
  sct_expect_done 2, 0
  sct_spike
