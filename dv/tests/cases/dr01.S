#include "sct.inc"

// One thread loads a word, runs an AMO on it and loads it again; then four warps take a
// test-and-test-and-set lock whose plain loads spin on the lock word.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  la s0, word
  slli t0, a0, 2
  add s0, s0, t0
  lw a1, 0(s0)
  li t1, 5
  amoadd.w a2, t1, (s0)
  lw a3, 0(s0)
  la s1, results
  add s1, s1, t0
  sw a1, 0(s1)
  sw a2, 512(s1)
  sw a3, 1024(s1)

  // TTAS LOCK
  la s0, lock
  li t1, 1
1:
  lw t0, 0(s0)
  bnez t0, 1b
  amoswap.w.aq t0, t1, (s0)
  bnez t0, 1b
  lw t2, 128(s0)
  addi t2, t2, 1
  sw t2, 128(s0)
  fence
  amoswap.w.rl x0, x0, (s0)
  exit

  .data
  .align 7
word:
  .set n, 0
  .rept 128
  .word 100 * n
  .set n, n + 1
  .endr
  .align 7
lock:
  .word 0
  .align 7
  .word 0

  .bss
  .align 7
results:
  .space 2048

  // A yield limit of 8 shortens the lock hand-overs, and every holder but the last of each warp
  // waits for its spinners to yield.
  sct_racy lock, lock + 4
  sct_apb_write 0x004, 0x00080001
  sct_launch kernel, 0, 128, 32
  sct_expect_done 0, 0
  sct_expect_word lock + 128, 128
  sct_expect_yields 4*31
