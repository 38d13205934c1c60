#include "sct.inc"

// Warp 1 of CTA 0 reaches an illegal instruction while the other warps of CTA 0 and the whole of
// CTA 1 keep working; CTA 0 traps with cause 1 and CTA 1 completes.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_WARP
  sct.id a2, SCT_ID_CTA
  la s0, results
  slli t0, a2, 10
  add s0, s0, t0
  slli t0, a0, 2
  add s0, s0, t0
  li t1, 40
1:
  addi t1, t1, -1
  sw t1, 0(s0)
  bnez t1, 1b
  bnez a2, 2f
  li t0, 1
  bne a1, t0, 2f
  .word 0xFFFFFFFF
2:
  li t1, 200
3:
  addi t1, t1, -1
  bnez t1, 3b
  sw a1, 0(s0)
  exit

  .bss
  .align 7
results:
  .space 2048

  sct_launch kernel, 0, 96, 32
  sct_launch kernel, 1, 64, 32
  sct_expect_done 0, 1, 1
  sct_expect_done 1, 0
