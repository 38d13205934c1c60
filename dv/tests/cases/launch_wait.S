#include "sct.inc"

// The second CTA needs shared memory and warp slots that the first holds, so its launch waits;
// the third fits beside the second.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_CTA
  // spin long enough that the next launch must wait
  li t1, 300
1:
  addi t1, t1, -1
  bnez t1, 1b
  la s0, results
  slli t0, a1, 9
  add s0, s0, t0
  slli t0, a0, 2
  add s0, s0, t0
  slli t1, a0, 2
  sts.w a0, 0(t1)
  lds.w t2, 0(t1)
  add t2, t2, a1
  sw t2, 0(s0)
  exit

  .bss
  .align 7
results:
  .space 4096

  sct_launch kernel, 0, 128, 32, 12288
  sct_launch kernel, 1, 96, 32, 8192
  sct_launch kernel, 2, 64, 32, 4096
  sct_expect_done 0, 0
  sct_expect_done 1, 0
  sct_expect_done 2, 0
