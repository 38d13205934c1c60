#include "sct.inc"

#ifndef THREADS
#define THREADS 256
#endif

// Every CTA takes all warp slots, and all its warps run the same code into a trap, so warp 0,
// launched first, normally traps first while later warps of the CTA may still be launching.
// Warps launched after the abort must issue nothing. A warp's second fetch packet waits behind
// the first fetches of the warps launched after it, so the traps that land inside the launch
// window are those of the first packet. The table below holds first packets with traps found
// at issue, in the ALU and in the LSU, behind results of different pipes, and runs twice, the
// first time with the line cold. The sled then moves an illegal instruction k no-ops behind the
// entry PC, and the last CTA takes a path without a trap and must complete on the freed slots.
  .section .text.kernel
  .globl kernel
kernel:
  .rept 41
  nop
  .endr
trap:
  .word 0xFFFFFFFF

  .align 7
first:
  .word 0xFFFFFFFF
  nop
  nop
  ecall
  jalr x0, 2(x0)
  nop
  addi x5, x0, 2
  jalr x0, 0(x5)
  mul x5, x0, x0
  jalr x0, 2(x5)
  fclass.s x5, f0
  jalr x0, 2(x5)
  sct.id x5, SCT_ID_PARAM
  jalr x0, 2(x5)
  ballot x5, x0
  jalr x0, 2(x5)
  beq x0, x0, .+6
  nop
  lw x6, 1(x0)
  nop
  nop
  lw x6, 1(x0)
  sw x0, 2(x0)
  nop
  lds.w x6, 0(x0)
  nop
  lds.w x6, 2(x0)
  nop
  lw x5, 64(x0)
  lw x6, 1(x5)
  div x5, x0, x0
  jalr x0, 3(x5)
first_end:

clean:
  sct.id t1, SCT_ID_TID
  sct.id a0, SCT_ID_CTA
  la s0, results
  slli a1, t1, 2
  add s0, s0, a1
  slli a1, a0, 16
  or a1, a1, t1
  sw a1, 0(s0)
  exit

  .bss
  .align 7
results:
  .space THREADS * 4

  // CTAs 100 + n and 116 + n enter the table at packet n, CTA 1 warms the sled, CTA 2 + k enters
  // it k no-ops before the trap and CTA 51 completes
  .irp pass, 100, 116
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  sct_launch first + 8 * \n, \pass + \n, THREADS, 32
  .endr
  .endr
  sct_launch kernel, 1, THREADS, 32
  .irp k, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31, 32, 33, 34, 35, 36, 37, 38, 39, 40
  sct_launch trap - 4 * \k, 2 + \k, THREADS, 32
  .endr
  sct_launch clean, 51, THREADS, 32

  .irp pass, 100, 116
  sct_expect_done \pass + 0, 1, 1
  sct_expect_done \pass + 1, 1, 11
  .irp n, 2, 3, 4, 5, 6, 7, 8
  sct_expect_done \pass + \n, 1, 3
  .endr
  sct_expect_done \pass + 9, 1, 5
  sct_expect_done \pass + 10, 1, 5
  sct_expect_done \pass + 11, 1, 6
  sct_expect_done \pass + 12, 1, 10
  sct_expect_done \pass + 13, 1, 5
  sct_expect_done \pass + 14, 1, 5
  sct_expect_done \pass + 15, 1, 3
  .endr
  sct_expect_done 1, 1, 1
  .irp k, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31, 32, 33, 34, 35, 36, 37, 38, 39, 40
  sct_expect_done 2 + \k, 1, 1
  .endr
  sct_expect_done 51, 0
  sct_expect_word results + 4 * (THREADS - 1), (51 << 16) | (THREADS - 1)
