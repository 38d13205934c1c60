#include "sct.inc"

// Stores into a line that answers DECERR trap every lane that wrote into it (cause 8); the atomic
// error range traps an AMO lane with cause 9 in another CTA.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_CTA
  la s0, target
  slli t0, a0, 2
  add s0, s0, t0
  bnez a1, 1f
  sw a0, 0(s0)
  sw a0, 128(s0)
  fence
  exit
1:
  la s0, counters
  sct.id t0, SCT_ID_LANE
  slli t0, t0, 2
  add s0, s0, t0
  amoadd.w t1, a0, (s0)
  exit

  .bss
  .align 7
target:
  .space 512
counters:
  .space 128

  sct_wrerr target + 128, target + 256, 3
  sct_atomerr counters + 20, counters + 24
  sct_launch kernel, 0, 32, 32
  sct_launch kernel, 1, 32, 32
  sct_expect_done 0, 1, 8
  sct_expect_done 1, 1, 9
