#include "sct.inc"

#ifndef DIV_STARVE_THREADS
#define DIV_STARVE_THREADS 256
#endif
#ifndef DIV_STARVE_PART_SHIFT
#define DIV_STARVE_PART_SHIFT 0
#endif
#define DIV_STARVE_SPINNERS 4
#define DIV_STARVE_CHAIN 8

// The youngest warp of each partition holds its lock word and frees it with a store of a value
// that takes a chain of DIV_STARVE_CHAIN dependent divides. The four oldest warps spin on the
// word with sixteen divides into x0 between loads of it, and the warps between them run ALU and
// FMA work. Without the divide turn every returned credit goes to an older spinner, the holder
// never issues its chain and the run ends at the cycle limit of the test line.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_LANE
  sct.id a1, SCT_ID_WARP
  sct.id a2, SCT_ID_NWARPS

  // ROLE AND LOCK WORD
  // Roles assume that warp k of the CTA takes slot k, as it does on an idle core, so it sits in
  // partition k mod 2 of the Large build, and that lower warps are older.
  andi t2, a1, (1 << DIV_STARVE_PART_SHIFT) - 1
  srli t1, a1, DIV_STARVE_PART_SHIFT
  srli a2, a2, DIV_STARVE_PART_SHIFT
  addi a2, a2, -1
  la s0, lock
  slli t0, t2, 7
  add s0, s0, t0
  beq t1, a2, holder
  li t0, DIV_STARVE_SPINNERS
  bltu t1, t0, spinner

  // FILLER
  // A warp held on a divide counts as passed over, so with divides alone issuing the holder
  // would soon win a credit by the starvation priority. The fillers keep the partition issuing,
  // so whenever a credit returns some spinner has again been passed over by 32 issues and wins
  // it as the older starving warp.
filler:
  .rept 4
  add x1, a0, a1
  fadd.s f1, f8, f9
  xor x2, a0, a1
  fmul.s f2, f8, f9
  sub x3, a0, a1
  fmadd.s f3, f8, f9, f10
  or x4, a0, a1
  fsub.s f4, f8, f9
  .endr
  lw t0, 0(s0)
  beqz t0, filler
  j finish

  // SPINNER
spinner:
  addi a3, a0, 5
  li a4, -987654321
  xor a4, a4, a0
1:
  .rept 8
  remu x0, a4, a3
  divu x0, a4, a3
  .endr
  lw t0, 0(s0)
  beqz t0, 1b
  j finish

  // HOLDER
  // The divisor is 3 in partition 0 and 4 in partition 1, so the two lock values differ.
holder:
  li x1, 0xEE6B2807
  add x1, x1, t2
  addi a3, t2, 3
  .rept DIV_STARVE_CHAIN
  divu x1, x1, a3
  .endr
  sw x1, 0(s0)
  mv t0, x1

  // RESULT
  // Loop counts depend on timing, and the lockstep model follows them through the racy loads of
  // the lock word. What is stored here depends only on the lock value, the thread and its warp.
finish:
  sct.id t1, SCT_ID_TID
  add a5, t0, t1
  addi a3, a1, 3
  divu a5, a5, a3
  slli t1, t1, 2
  la t2, results
  add t2, t2, t1
  sw a5, 0(t2)
  exit

  .data
  .align 7
lock:
  .word 0
  .align 7
  .word 0

  .bss
  .align 7
results:
  .space 4 * DIV_STARVE_THREADS

  sct_racy lock, lock + 256
  sct_launch kernel, 0, DIV_STARVE_THREADS, 32
  sct_expect_done 0, 0
  sct_expect_word lock, 609663
#if DIV_STARVE_PART_SHIFT
  sct_expect_word lock + 128, 61035
#endif
