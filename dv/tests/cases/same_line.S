#include "sct.inc"

// Every warp's second instruction loads the same line. The warps start a few cycles apart, so
// the later requests merge into the first one's MSHR. After each CTA barrier the released warps
// load one new line in consecutive cycles, so a request is decided while the previous one for
// its line is taking the MSHR. The harness fails the test on a second read of a line that is
// still being read, and every value is compared. Eight lines.
  .section .text.kernel
  .globl kernel
kernel:
  lui t0, %hi(lines)
  lw a3, %lo(lines + 8)(t0)
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_LANE
  la s0, lines + 128
  slli t0, a1, 2
  add s0, s0, t0
  li a4, 7
  mv a5, a3

1:
  bar.sync
  lw a2, 0(s0)
  add a5, a5, a2
  addi s0, s0, 128
  addi a4, a4, -1
  bnez a4, 1b

  la s1, results
  slli t0, a0, 2
  add s1, s1, t0
  sw a5, 0(s1)
  exit

  .bss
  .align 7
lines:
  .space 8 * 128
results:
  .space 1024

  sct_fill lines, 8 * 128, 41
  sct_launch kernel, 0, 256, 32
  sct_expect_done 0, 0
