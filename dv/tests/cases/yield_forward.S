#include "sct.inc"

// The yield count reaches the limit of 2 in a uniform loop while no other thread is ready or
// yielded. A loop of one trip in even lanes and two in odd lanes then splits the warp, and the
// odd lanes leave it by a branch that is not taken while the even lanes wait ready at the
// cb.wait. Reduced from gen_branch seed 1004.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_LANE
  li t0, 3
1:
  addi t0, t0, -1
  bnez t0, 1b

  cb.add 1
  andi t1, a0, 1
  addi t1, t1, 1
2:
  addi t1, t1, -1
  bnez t1, 2b
  cb.wait 1

  la s0, results
  slli t0, a0, 2
  add s0, s0, t0
  sw t1, 0(s0)
  exit

  .bss
  .align 7
results:
  .space 128

  sct_apb_write 0x004, 0x00020001
  sct_launch kernel, 0, 32, 32
  sct_expect_done 0, 0
