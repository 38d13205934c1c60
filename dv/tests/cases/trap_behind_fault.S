#include "sct.inc"

// Precise traps beside loads still out, with a read latency of 600 cycles.
// - CTA 0: warp 2 loads a line whose beats answer SLVERR. Warp 0 then runs a divide, a square
//   root, a shared load and a global store and reaches ECALL behind them, hundreds of cycles
//   before that load retires with cause 7, so the report carries the ECALL. The faulting load
//   retires after the abort.
// - CTA 1: warp 0 itself loads the errored line, then divides, takes a square root and reaches
//   EBREAK. Either trap may come first, so the report is left to the harness.
// - CTA 2: warps 1 to 3 gather one line per lane, which takes every MSHR. Warp 0 then gathers,
//   is refused and reaches ECALL with its load in the replay queue, so the replay issues after
//   the warp has reached its trap.
// In CTAs 0 and 1, warps 1 and 3 keep misses, divides and SFU work in flight. The store after
// each trapping instruction must never issue.
  .section .text.kernel
  .globl kernel

// Thread IDs, output word of the thread, and the busy warps.
.macro prologue cta
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_WARP
  la s0, results + \cta * 512
  slli t0, a0, 2
  add s0, s0, t0
  la s1, bad
  slli t0, a0, 2
  andi t0, t0, 127
  add s1, s1, t0
  li t0, 1
  beq a1, t0, 1f
  li t0, 3
  bne a1, t0, 3f

  // WARPS 1 AND 3: MISSES, DIVIDES AND RECIPROCALS
1:
  la a5, source
  slli t0, a0, 2
  add a5, a5, t0
  li t0, 6
  li a4, 0x6FFF1234
2:
  lw t1, 0(a5)
  addi a3, a0, 9
  remu t2, a4, a3
  fcvt.s.w f3, t1
  sfu.rcp f4, f3
  fmv.x.w a3, f4
  add t1, t1, t2
  add t1, t1, a3
  sw t1, 0(s0)
  addi a5, a5, 128 * 4
  addi a4, a4, -31
  addi t0, t0, -1
  bnez t0, 2b
  exit
3:
.endm

// Divide, square root and shared load of warp 0, all still in flight at its trap. Each use
// starts a code line, so no refill comes between them and the trapping instruction.
.macro inflight
  addi a3, a0, 7
  fcvt.s.w f1, a3
  li a4, 0x7FFFFFFF
  fadd.s f1, f1, f1
  andi t0, a0, 31
  slli t0, t0, 2
  sts.w a3, 0(t0)
  divu t2, a4, a3
  fsqrt.s f2, f1
  lds.w t1, 0(t0)
.endm

kernel:
entry_first:
  prologue 0
  bnez a1, 4f
  j 6f
  .balign 128
6:
  inflight
  sw a3, 0(s0)
  ecall
  sw a1, 0(s0)
  exit

  // WARP 2: THE ERRORED LINE
4:
  lw t1, 0(s1)
  add t1, t1, t1
  sw t1, 0(s0)
  exit

entry_same:
  prologue 1
  bnez a1, 5f
  j 6f
  .balign 128
6:
  lw a5, 0(s1)
  inflight
  ebreak
  sw a1, 0(s0)
  exit
5:
  sw a0, 0(s0)
  exit

entry_replay:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_WARP
  la s0, results + 2 * 512
  slli t0, a0, 2
  add s0, s0, t0
  la s1, gather
  slli t0, a0, 7
  add s1, s1, t0
  bnez a1, 7f

  // WARP 0: A LATE GATHER, THEN ECALL
  li t0, 100
8:
  addi t0, t0, -1
  bnez t0, 8b
  j 6f
  .balign 128
6:
  lw a5, 4(s1)
  ecall
  sw a1, 0(s0)
  exit

  // WARPS 1 TO 3: TWO GATHERS EACH
7:
  lw a4, 0(s1)
  li t0, 16384
  add s1, s1, t0
  lw a5, 0(s1)
  add a4, a4, a5
  sw a4, 0(s0)
  exit

  .data
  .align 7
source:
  .set n, 0
  .rept 32 * 32
  .word n * 11 + 3
  .set n, n + 1
  .endr
bad:
  .set n, 0
  .rept 32
  .word 0xBAD00 + n
  .set n, n + 1
  .endr

  .bss
  .align 7
results:
  .space 512 * 3
gather:
  .space 2 * 16384

  sct_rderr bad, bad + 128, 2
  sct_launch entry_first, 0, 128, 32, 1024
  sct_launch entry_same, 1, 128, 32, 1024
  sct_launch entry_replay, 2, 128, 32
  sct_expect_done 0, 1, 11
  sct_expect_done 2, 1, 11
