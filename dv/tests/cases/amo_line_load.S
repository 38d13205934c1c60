#include "sct.inc"

// All eight warps work on one line L. Warp 0 runs amoadd.w on words 0 to 7 and warp 1 stores
// to words 8 to 15, both evicting L over and over, while warps 2 to 7 load words 16 to 31 with
// independent loads. Each load miss takes an MSHR whose read address must wait for the atomics
// and writes to L still unanswered. Atomic responses and write responses arrive in most cycles
// while the loads are decided, so some load takes its MSHR in the cycle of a response, and the
// latency sweep moves every response by one cycle against the others.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_LANE
  sct.id a2, SCT_ID_WARP
  la s0, line
  li a4, 16
  li a5, 0
  li t0, 1
  beqz a2, 1f
  beq a2, t0, 2f
  j 3f

  // WARP 0: ATOMICS ON WORDS 0 TO 7
1:
  andi t1, a1, 7
  slli t1, t1, 2
  add s0, s0, t1
  addi t2, a1, 1
11:
  amoadd.w a3, t2, (s0)
  add a5, a5, a3
  addi a4, a4, -1
  bnez a4, 11b
  j 4f

  // WARP 1: STORES TO WORDS 8 TO 15
2:
  andi t1, a1, 7
  slli t1, t1, 2
  add s0, s0, t1
21:
  slli t2, a4, 8
  add t2, t2, a1
  sw t2, 32(s0)
  addi a4, a4, -1
  bnez a4, 21b
  j 4f

  // OTHER WARPS: LOADS OF WORDS 16 TO 31
3:
  andi t1, a1, 15
  slli t1, t1, 2
  add s0, s0, t1
31:
  lw a3, 64(s0)
  lw t0, 64(s0)
  lw t1, 64(s0)
  lw t2, 64(s0)
  add a5, a5, a3
  add a5, a5, t0
  add a5, a5, t1
  add a5, a5, t2
  addi a4, a4, -1
  bnez a4, 31b

4:
  la s1, results
  slli t0, a0, 2
  add s1, s1, t0
  sw a5, 0(s1)
  exit

  .bss
  .align 7
line:
  .space 128
results:
  .space 1024

  sct_fill line, 128, 59
  sct_launch kernel, 0, 256, 32
  sct_expect_done 0, 0
