#include "sct.inc"

// Four warps spin with amoswap on a lock whose counter shares its line; every thread increments
// the counter once under the lock.
  .section .text.kernel
  .globl kernel
kernel:
  la s0, lock
  li t1, 1
retry:
  amoswap.w.aq t0, t1, (s0)
  bnez t0, retry
  lw t2, 4(s0)
  addi t2, t2, 1
  sw t2, 4(s0)
  fence
  amoswap.w.rl x0, x0, (s0)
  exit

  .data
  .align 7
lock:
  .word 0
  .word 0

  // A yield limit of 8 keeps the lock handoffs short while four warps flood the atomic port.
  sct_apb_write 0x004, 0x00080001
  sct_launch kernel, 0, 128, 32
  sct_expect_done 0, 0
  sct_expect_word lock + 4, 128
