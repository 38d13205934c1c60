#include "sct.inc"

// Precise traps right behind work still in flight. In every CTA, warp 1 issues a long divide, a
// load that misses and an SFU reciprocal, and then at once its trapping instruction, followed by
// a store that must never issue. Warps 0, 2 and 3 run a loop of misses, divides and SFU work
// and are still issuing when warp 1 traps. Each CTA takes a different cause: ECALL, an illegal
// encoding, an illegal register, EBREAK, and a jump into a code line whose refill answers
// SLVERR.
  .section .text.kernel
  .globl kernel

// BUSY WARPS
// Each turn loads a new line, divides and takes a reciprocal, and stores the sum.
.macro busy_warps
  la s1, source
  slli t0, a0, 2
  add s1, s1, t0
  li t0, 24
  li a4, 0x7FFFF3A1
1:
  lw t1, 0(s1)
  addi a3, a0, 3
  divu t2, a4, a3
  fcvt.s.w f3, t1
  sfu.rcp f4, f3
  fmv.x.w a5, f4
  add t1, t1, t2
  add t1, t1, a5
  sw t1, 0(s0)
  addi s1, s1, 128
  addi a4, a4, -77
  addi t0, t0, -1
  bnez t0, 1b
  exit
.endm

// WARP 1 UP TO ITS TRAP
// The head and the trapping instruction share one code line, so no refill comes between them.
.macro trapper_head
  la s1, source + 40 * 128
  slli t0, a0, 2
  add s1, s1, t0
  addi a3, a0, 5
  fcvt.s.w f1, a3
  li a4, 0x7FFFFFFF
  fadd.s f1, f1, f1
  divu t2, a4, a3
  lw t1, 0(s1)
  sfu.rcp f2, f1
.endm

// Thread IDs, output word of the thread, and the split between warp 1 and the others.
.macro prologue cta
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_WARP
  la s0, results + \cta * 512
  slli t0, a0, 2
  add s0, s0, t0
  li t0, 1
  beq a1, t0, 2f
  busy_warps
  .balign 128
2:
  trapper_head
.endm

kernel:
entry_ecall:
  prologue 0
  ecall
  sw a1, 0(s0)
  exit

entry_illegal:
  prologue 1
  .word 0x00000000
  sw a1, 0(s0)
  exit

entry_register:
  prologue 2
  add x16, t1, t2
  sw a1, 0(s0)
  exit

entry_ebreak:
  prologue 3
  ebreak
  sw a1, 0(s0)
  exit

entry_fetch:
  prologue 4
  j faulty
  sw a1, 0(s0)
  exit

  // CODE LINE WITH A REFILL ERROR
  .balign 128
  .space 128
faulty:
  sw a1, 0(s0)
  exit
  .balign 128

  .data
  .align 7
source:
  .set n, 0
  .rept 72 * 32
  .word n * 13 + 5
  .set n, n + 1
  .endr

  .bss
  .align 7
results:
  .space 512 * 5

  sct_rderr faulty, faulty + 128, 2
  sct_launch entry_ecall, 0, 128, 32
  sct_launch entry_illegal, 1, 128, 32
  sct_launch entry_register, 2, 128, 32
  sct_launch entry_ebreak, 3, 128, 32
  sct_launch entry_fetch, 4, 128, 32
  sct_expect_done 0, 1, 11
  sct_expect_done 1, 1, 1
  sct_expect_done 2, 1, 2
  sct_expect_done 3, 1, 12
  sct_expect_done 4, 1, 4
