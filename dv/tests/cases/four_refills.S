#include "sct.inc"

// Each of eight warps jumps by its warp index to its own code line, none of them cached yet, so
// with a long read latency the instruction cache has four refills in flight at once and the
// other warps wait for a free refill.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a1, SCT_ID_WARP
  slli t0, a1, 7
  la t1, lines
  add t1, t1, t0
  jr t1

  .macro line k
  .align 7
  sct.id a0, SCT_ID_TID
  la s0, results
  slli t0, a0, 2
  add s0, s0, t0
  li t2, 0x1000 * (\k + 1)
  add t2, t2, a0
  sw t2, 0(s0)
  exit
  .endm

  .align 7
lines:
  .irp k, 0, 1, 2, 3, 4, 5, 6, 7
  line \k
  .endr

  .bss
  .align 7
results:
  .space 1024

  sct_launch kernel, 0, 256, 32
  sct_expect_done 0, 0
  sct_expect_word results + 4 * 255, 0x8000 + 255
