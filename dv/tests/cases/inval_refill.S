#include "sct.inc"

// Warp 1 jumps to a line that is not cached while warp 0 spins and then reaches an illegal
// instruction, so the CTA traps and is reported with the refill of that line still out. The next
// phase replaces the line's code and invalidates the instruction cache over APB while the refill
// is in flight. The refill must not be installed, and the CTA launched at that line must run the
// new code.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a1, SCT_ID_WARP
  bnez a1, target
  li t1, 3
1:
  addi t1, t1, -1
  bnez t1, 1b
  .word 0xFFFFFFFF

  .align 7
target:
  sct.id a0, SCT_ID_TID
  lui s0, %hi(results)
  addi s0, s0, %lo(results)
  slli t0, a0, 2
  add s0, s0, t0
  li t1, 1
  sw t1, 256(s0)
  exit

  .align 7
replacement:
  sct.id a0, SCT_ID_TID
  lui s0, %hi(results)
  addi s0, s0, %lo(results)
  slli t0, a0, 2
  add s0, s0, t0
  li t1, 2
  sw t1, 128(s0)
  exit

  .bss
  .align 7
results:
  .space 512

  sct_launch kernel, 0, 64, 32
  sct_phase
  sct_copy replacement, target, 128
  sct_apb_write 0x004, CTRL_DEFAULT | 4
  sct_launch target, 1, 32, 32
  sct_expect_done 0, 1, 1
  sct_expect_done 1, 0
  sct_expect_word results + 256, 0
  sct_expect_word results + 128, 2
