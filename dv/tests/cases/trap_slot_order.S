#include "sct.inc"

// Dispatch places a CTA's warp 0 in the partition with fewer resident warps and each warp in the
// lowest free slot of its partition. CTAs 1 to 5 take one warp each in slots 0 to 4, and CTAs 1
// and 4 leave early with the shared memory that the pair CTAs wait for. Every pair CTA then gets
// warp 0 in slot 3 and warp 1 in slot 0, one CTA at a time, and both of its warps trap. When the
// two traps are seen in one cycle, the report must name warp 0. The barrier version times the
// traps by fetch and issue alone. With LOAD_PAIR, warp 0's jump waits for a load and warp 1 traps
// on a load of its own, so that the read jitter moves the two traps around each other.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a1, SCT_ID_CTA
  sct.id a2, SCT_ID_WARP
  li t0, 6
  bgeu a1, t0, pair
  li t0, 1
  beq a1, t0, early
  li t0, 4
  beq a1, t0, early

  // RESIDENT WARPS
  li t0, 800
1:
  addi a3, a3, 1
  addi t0, t0, -1
  bnez t0, 1b
  exit

  // LEAVE ONCE CTA 5 IS PLACED
early:
  li t0, 50
2:
  addi t0, t0, -1
  bnez t0, 2b
  exit

#ifdef LOAD_PAIR
  // LOAD AND JUMP
  // Warp 0 jumps to a misaligned target once its load returns, and warp 1 traps on lane 31 of a
  // load of another line.
pair:
  sct.id a0, SCT_ID_LANE
  la s0, lines
  addi t1, a1, -6
  slli t1, t1, 8
  add s0, s0, t1
  slli t1, a2, 7
  add s0, s0, t1
  slli t1, a0, 2
  add s0, s0, t1
  la t0, target
  addi t0, t0, 2
  addi t1, a0, 1
  srli t1, t1, 5
  bnez a2, 5f
  lw a5, 0(s0)
  add t0, t0, a5
  jalr x0, t0, 0
5:
  add s0, s0, t1
  lw a5, 0(s0)
  exit
  .align 3
target:
  nop
  exit

  .data
  .align 7
lines:
  .space 256 * 16
#else
  // TWO WARPS TRAP TOGETHER
  // The first pass runs block 0 of both warps and returns, which brings the line of every block
  // into the instruction cache. The second pass runs the block that the table gives for the
  // warp, a misaligned jump after zero to two adds, with or without a no-op ahead of the barrier
  // that moves the jump within its fetch packet.
pair:
  la t1, table
  addi t2, a1, -6
  slli t2, t2, 1
  add t1, t1, t2
  add t1, t1, a2
  lbu t1, 0(t1)
  slli t1, t1, 4
  la t2, blocks
  la t0, 4f
  jalr x0, t2, 0
4:
  add t2, t2, t1
  la t0, target
  addi t0, t0, 2
  jalr x0, t2, 0

  .align 7
blocks:
  .irp k, 0, 1, 2
  bar.sync
  .rept \k
  addi a3, a3, 1
  .endr
  jalr x0, t0, 0
  .align 4
  .endr
  .irp k, 0, 1
  nop
  bar.sync
  .rept \k
  addi a3, a3, 1
  .endr
  jalr x0, t0, 0
  .align 4
  .endr
target:
  nop
  exit

  .data
table:
  .byte 0, 0, 1, 0, 2, 0, 0, 1, 1, 1, 2, 1, 0, 2, 1, 2
  .byte 2, 2, 3, 0, 0, 3, 3, 3, 4, 0, 0, 4, 3, 1, 1, 3
#endif

  sct_launch kernel, 1, 32, 32, 20480
  sct_launch kernel, 2, 32, 32
  sct_launch kernel, 3, 32, 32
  sct_launch kernel, 4, 32, 32, 20480
  sct_launch kernel, 5, 32, 32
  .irp c, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21
  sct_launch kernel, \c, 64, 32, 49152
  .endr
  sct_expect_done 1, 0
  sct_expect_done 4, 0
#ifndef LOAD_PAIR
  .irp c, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21
  sct_expect_done \c, 1, 3
  .endr
#endif
  sct_expect_done 2, 0
  sct_expect_done 3, 0
  sct_expect_done 5, 0
