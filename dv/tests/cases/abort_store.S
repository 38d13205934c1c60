#include "sct.inc"

// CTA 0 traps while stores of its other warps wait in the replay queue.
// - Lanes 0 and 1 of warp 3 send one amoadd.w to line L1 and one to line L2 (atomic latency
//   1200).
// - Warps 1 and 2 then load L1 and L2, which miss and hold their reads while the atomics are
//   out, and each stores to its line L and to a free line A in one instruction, half the lanes
//   each, in the two lane orders. The part for L is refused for order and waits for the refill.
// - Warp 4 stores to 64 lines, so with a write latency of 600 the write tracker fills and its
//   second store is refused.
// - After about ten loop turns warp 0 loads a line that answers SLVERR (read latency 100), so
//   the CTA aborts with those three stores still waiting and the parts already accepted still
//   unanswered.
// CTAs 1 and 2 run beside it, and CTA 3 runs after it.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_LANE
  sct.id a2, SCT_ID_WARP
  sct.id a3, SCT_ID_CTA
  slli t1, a1, 2
  li t2, 1
  bnez a3, 5f
  la s0, lines
  li t0, 3
  beq a2, t0, 3f
  li t0, 4
  beq a2, t0, 4f
  beqz a2, 6f
  beq a2, t2, 1f

  // WARP 2: LINE L2 IN LANES 0 TO 15, LINE A2 IN LANES 16 TO 31
  li a5, 3
  call delay
  addi s0, s0, 512
  lw a4, 0(s0)
  andi t0, a1, 16
  slli t0, t0, 3
  add t0, t1, t0
  add t0, s0, t0
  sw a0, 0(t0)
  j 7f

  // WARP 1: LINE A1 IN LANES 0 TO 15, LINE L1 IN LANES 16 TO 31
1:
  li a5, 3
  call delay
  lw a4, 0(s0)
  andi t0, a1, 16
  slli t0, t0, 3
  sub t0, t1, t0
  add t0, s0, t0
  sw a0, 128(t0)
  j 7f

  // WARP 3: ATOMICS THAT HOLD THE REFILLS OF L1 AND L2
3:
  li t0, 2
  bgeu a1, t0, 7f
  li t0, 512 + 76
  mul t0, t0, a1
  add t0, t0, s0
  addi t0, t0, 4
  amoadd.w a4, t2, (t0)
  j 7f

  // WARP 4: WRITE TRACKER FULL
4:
  la s0, flood
  slli t0, a1, 7
  add s0, s0, t0
  sw a0, 0(s0)
  li t0, 4096
  add s0, s0, t0
  sw a0, 0(s0)
  j 7f

  // WARP 0: THE ERROR
6:
  li a5, 10
  call delay
  la s0, bad
  add s0, s0, t1
  lw a4, 0(s0)
  j 7f

  // OTHER CTAS: A COPY
5:
  la s0, source
  add s0, s0, t1
  lw a4, 0(s0)
  lw a5, 128(s0)
  add a4, a4, a5
  la s1, target
  slli t0, a3, 7
  add s1, s1, t0
  add s1, s1, t1
  sw a4, 0(s1)
7:
  exit

delay:
  addi a5, a5, -1
  bnez a5, delay
  ret

  .bss
  .align 7
bad:
  .space 128
lines:
  .space 1024
flood:
  .space 2 * 4096
source:
  .space 256
target:
  .space 4 * 128

  sct_fill lines, 1024, 61
  sct_fill source, 256, 67
  sct_rderr bad, bad + 128, 2
  sct_launch kernel, 0, 160, 32
  sct_launch kernel, 1, 32, 32
  sct_launch kernel, 2, 32, 32
  sct_phase
  sct_launch kernel, 3, 32, 32
  sct_expect_done 0, 1, 7
  sct_expect_done 1, 0
  sct_expect_done 2, 0
  sct_expect_done 3, 0
