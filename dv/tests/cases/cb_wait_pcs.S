#include "sct.inc"

// Threads of one convergence barrier wait at different cb.wait instructions. A release by
// cb.wait sends every arrived thread to the instruction after the releasing cb.wait, and a
// release by exit sends each thread to the instruction after its own cb.wait.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_LANE
  la s0, results
  slli t0, a0, 5
  add s0, s0, t0

  // HIGHER WAIT RELEASES
  // Even lanes fall through, run first and wait at the lower cb.wait.
  cb.add 0
  li a2, 0
  andi t0, a1, 1
  bnez t0, 2f
  addi a2, a2, 5
  cb.wait 0
  addi a2, a2, 1000
  j 3f
2:
  addi a2, a2, 7
  cb.wait 0
  addi a2, a2, 20
3:
  sw a2, 0(s0)

  // LOWER WAIT RELEASES
  // The lower arm yields, so the higher arm waits first.
  cb.add 1
  li a3, 0
  andi t0, a1, 2
  bnez t0, 5f
  yield
  addi a3, a3, 3
  cb.wait 1
  addi a3, a3, 40
  j 6f
5:
  addi a3, a3, 9
  cb.wait 1
  addi a3, a3, 2000
6:
  sw a3, 4(s0)

  // THREE WAITS
  // Lanes by remainder modulo 3 wait in the order 2, 0, 1; the last wait releases.
  cb.add 2
  li a4, 0
  li t2, 3
  remu t0, a1, t2
  beqz t0, 8f
  addi t0, t0, -1
  beqz t0, 9f
  addi a4, a4, 300
  cb.wait 2
  addi a4, a4, 1
  j 10f
8:
  addi a4, a4, 100
  cb.wait 2
  addi a4, a4, 10
  j 10f
9:
  addi a4, a4, 200
  cb.wait 2
  addi a4, a4, 1000
10:
  sw a4, 8(s0)

  // NON-PARTICIPANTS WAIT ELSEWHERE
  // Even lanes join barrier 4 and yield; odd lanes wait on it without joining.
  li a5, 0
  andi t0, a1, 1
  bnez t0, 12f
  cb.add 4
  yield
  addi a5, a5, 4
  cb.wait 4
  addi a5, a5, 50
  j 13f
12:
  addi a5, a5, 6
  cb.wait 4
  addi a5, a5, 1700
13:
  sw a5, 16(s0)

  // RELEASE BY EXIT
  // Lanes 12 to 15 of each 16 exit last; the others wait at three cb.wait instructions and
  // resume after their own.
  li a6, 0
  cb.add 5
  andi t0, a1, 12
  li t1, 12
  beq t0, t1, 17f
  li t1, 8
  beq t0, t1, 16f
  li t1, 4
  beq t0, t1, 15f
  addi a6, a6, 1
  cb.wait 5
  addi a6, a6, 10
  j 18f
15:
  addi a6, a6, 2
  cb.wait 5
  addi a6, a6, 20
  j 18f
16:
  addi a6, a6, 3
  cb.wait 5
  addi a6, a6, 30
  j 18f
17:
  li a6, 77
  sw a6, 12(s0)
  exit
18:
  sw a6, 12(s0)
  exit

  .bss
  .align 7
results:
  .space 32 * 80

  sct_launch kernel, 1, 80, 64
  sct_expect_done 1, 0
  // thread 0
  sct_expect_word results + 0, 25
  sct_expect_word results + 4, 43
  sct_expect_word results + 8, 1100
  sct_expect_word results + 12, 11
  sct_expect_word results + 16, 54
  // thread 1
  sct_expect_word results + 32 + 0, 27
  sct_expect_word results + 32 + 4, 43
  sct_expect_word results + 32 + 8, 1200
  sct_expect_word results + 32 + 16, 56
  // thread 6
  sct_expect_word results + 192 + 4, 49
  sct_expect_word results + 192 + 12, 22
  // thread 8
  sct_expect_word results + 256 + 8, 1300
  sct_expect_word results + 256 + 12, 33
  // thread 77, lane 13 of the partial warp
  sct_expect_word results + 2464 + 12, 77
