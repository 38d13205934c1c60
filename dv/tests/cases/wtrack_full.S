#include "sct.inc"

// Eight warps each store to eight lines of their own with no load between, 64 write bursts
// against a long write latency, so the write tracker fills and later stores wait for it.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_WARP
  sct.id a2, SCT_ID_LANE
  la s0, results
  slli t0, a1, 10
  add s0, s0, t0
  slli t0, a2, 2
  add s0, s0, t0
  addi t1, a0, 1
  addi t2, a0, 2
  sw a0, 0(s0)
  sw t1, 128(s0)
  sw t2, 256(s0)
  sw a0, 384(s0)
  sw t1, 512(s0)
  sw t2, 640(s0)
  sw a0, 768(s0)
  sw t1, 896(s0)
  exit

  .bss
  .align 7
results:
  .space 8192

  sct_launch kernel, 0, 256, 32
  sct_expect_done 0, 0
  sct_expect_word results + 7 * 1024 + 896 + 4 * 31, 256
