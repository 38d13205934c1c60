#include "sct.inc"

// Eight warps gather one line per lane, four times over, so misses far outnumber the MSHRs and
// are refused and replayed; one load overwrites its own address register.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  la s0, source
  slli t0, a0, 7
  add s0, s0, t0
  lw a1, 0(s0)
  lw a2, 4(s0)
  li t1, 65536
  add a3, s0, t1
  lw a3, 8(a3)
  add a4, s0, t1
  add a4, a4, t1
  lw a4, 12(a4)
  add a1, a1, a2
  add a1, a1, a3
  add a1, a1, a4
  la s1, results
  slli t0, a0, 2
  add s1, s1, t0
  sw a1, 0(s1)
  exit

  .bss
  .align 7
source:
  .space 3 * 65536
results:
  .space 1024

  sct_fill source, 3 * 65536, 5
  sct_launch kernel, 0, 256, 32
  sct_expect_done 0, 0
