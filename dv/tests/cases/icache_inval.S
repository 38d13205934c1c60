#include "sct.inc"

// Code at one address is replaced behind the core and the instruction cache is invalidated over
// APB; the second kernel launched at the same address must run the new code.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  lui s0, %hi(results)
  addi s0, s0, %lo(results)
  slli t0, a0, 2
  add s0, s0, t0
  li t1, 1
  sw t1, 0(s0)
  exit
kernel_end:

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
  .space 256

  sct_launch kernel, 0, 32, 32
  sct_phase
  sct_copy replacement, kernel, 128
  sct_apb_write 0x004, CTRL_DEFAULT | 4
  sct_launch kernel, 1, 32, 32
  sct_expect_done 0, 0
  sct_expect_done 1, 0
  sct_expect_word results, 1
  sct_expect_word results + 128, 2
