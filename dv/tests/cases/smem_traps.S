#include "sct.inc"

// Shared accesses with misaligned, out-of-range and good lanes in one instruction: CTA 0 stores
// with lane 2 misaligned and lanes 16 to 31 past the CTA's 1,000 bytes, CTA 1 loads the same way.
// Both report the misaligned lane only.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_LANE
  sct.id a1, SCT_ID_CTA
  slli t0, a0, 6
  li t1, 2
  bne a0, t1, 1f
  addi t0, t0, 2
1:
  bnez a1, 2f
  sts.w a0, 0(t0)
  exit
2:
  lds.w t2, 0(t0)
  add t2, t2, t2
  exit

  sct_launch kernel, 0, 32, 32, 1000
  sct_launch kernel, 1, 32, 32, 1000
  sct_expect_done 0, 1, 6
  sct_expect_done 1, 1, 5
