#include "sct.inc"

// Two warps reach the CTA barrier from two divergent paths while a quarter of the threads exit
// early; after the barrier every thread reads what the other warp wrote before it.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_LANE
  andi t0, a1, 3
  li t1, 3
  bne t0, t1, 1f
  exit
1:
  slli s0, a0, 2
  andi t0, a1, 1
  beqz t0, 2f
  li t1, 3
  mul t2, a0, t1
  sts.w t2, 0(s0)
  bar.sync
  j 3f
2:
  li t1, 5
  mul t2, a0, t1
  sts.w t2, 0(s0)
  bar.sync
3:
  addi a2, a0, 32
  andi a2, a2, 63
  slli a2, a2, 2
  lds.w t2, 0(a2)
  la s1, results
  add s1, s1, s0
  sw t2, 0(s1)

  // second round: only even lanes arrive, the odd ones exit first
  andi t0, a1, 1
  beqz t0, 4f
  exit
4:
  addi t2, t2, 1
  sts.w t2, 0(s0)
  bar.sync
  lds.w t2, 0(a2)
  sw t2, 256(s1)
  exit

  .bss
  .align 7
results:
  .space 512

  sct_launch kernel, 0, 64, 32, 256
  sct_expect_done 0, 0
