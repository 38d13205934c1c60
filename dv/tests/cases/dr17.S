#include "sct.inc"

// Lanes 16 to 31 and lanes 0 to 15 call one function that joins barrier 0, loops with a yield
// and waits. Some upper lanes loop zero times and wait before the lower half joins the barrier,
// so the later cb.add must keep their arrival.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_LANE
  la s0, results
  slli t0, a0, 4
  add s0, s0, t0
  li s1, 0
  cb.add 1
  li t0, 16
  bltu a1, t0, low
  j high

// FUNCTION
// a2 is the trip count, s1 counts trips and the release.
func:
  cb.add 0
  mv t1, a2
  beqz t1, 2f
1:
  addi s1, s1, 1
  yield
  addi t1, t1, -1
  bnez t1, 1b
2:
  cb.wait 0
  addi s1, s1, 100
  ret

// UPPER HALF
// Lanes with bit 2 clear loop zero times.
high:
  andi t0, a1, 3
  srli t2, a1, 2
  andi t2, t2, 1
  mul a2, t0, t2
  jal func
  j join

// LOWER HALF
low:
  andi a2, a1, 3
  jal func

join:
  cb.wait 1
  sw s1, 0(s0)
  sw a2, 4(s0)
  sw ra, 8(s0)
  exit

  .bss
  .align 7
results:
  .space 16 * 64

  sct_launch kernel, 7, 64, 32
  sct_expect_done 7, 0
  sct_expect_word results + 16 * 0, 100
  sct_expect_word results + 16 * 5, 101
  sct_expect_word results + 16 * 16, 100
  sct_expect_word results + 16 * 20, 100
  sct_expect_word results + 16 * 23, 103
  sct_expect_word results + 16 * 63, 103
