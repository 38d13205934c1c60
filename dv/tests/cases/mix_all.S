#include "sct.inc"

#ifndef MIX_THREADS
#define MIX_THREADS 256
#endif

// Every unit at once: each thread gathers two words, one of them from lines spread over 64 KB
// so that gathers are refused for MSHRs and replayed, splits its warp on the data into an FMA
// arm and an SFU arm that reach the CTA barrier on their own paths, runs a loop whose trip count
// it loaded, adds to shared counters that every warp shares and to a global counter, and stores
// across line boundaries. After the barrier thread 0 sums the shared counters, which must come
// to the thread count.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_LANE
  sct.id a2, SCT_ID_WARP

  // CLEAR SHARED COUNTERS
  bnez a2, 1f
  slli t0, a1, 2
  sts.w x0, 0(t0)
  sts.w x0, 128(t0)
1:
  bar.sync

  // GATHER
  la s0, source
  slli t0, a0, 2
  add t1, s0, t0
  lw a3, 64(t1)
  li t2, 37
  mul t2, a0, t2
  slli t2, t2, 18
  srli t2, t2, 16
  add t2, s0, t2
  lw a4, 0(t2)

  // SHARED ATOMICS
  // Counter a3 mod 32 is shared by every warp. The per-warp word at 128 + 4 x warp is added
  // to by its own lanes only, so the values returned follow lane order.
  li t0, 1
  andi t1, a3, 31
  slli t1, t1, 2
  amos.add x0, t0, t1
  slli t1, a2, 2
  addi t1, t1, 128
  addi t2, a1, 1
  amos.add a5, t2, t1

  // GLOBAL ATOMIC
  la t1, atomic_sum
  andi t2, a0, 7
  addi t2, t2, 1
  amoadd.w x0, t2, (t1)

  // SPLIT ON DATA
  fcvt.s.w f0, a3
  li t0, 0x3A800000
  fmv.w.x f1, t0
  cb.add 1
  andi t0, a4, 3
  beqz t0, sfu_arm

  // FMA ARM
  fcvt.s.w f2, a4
  fmul.s f0, f0, f1
  fmadd.s f3, f0, f1, f2
  fmadd.s f3, f3, f0, f1, rtz
  fmsub.s f4, f3, f3, f2, rdn
  fnmadd.s f4, f4, f1, f3, rup
  fmadd.s f5, f4, f0, f3, rmm
  bar.sync
  j merge

  // SFU ARM
  // The input is scaled into [-1, 1) so that sine and cosine are held to their bound.
sfu_arm:
  li t0, 0xFFF
  and t0, a4, t0
  fcvt.s.w f2, t0
  li t0, 0x3A000000
  fmv.w.x f6, t0
  li t0, 0x3F800000
  fmv.w.x f7, t0
  fmsub.s f2, f2, f6, f7
  sfu.sin f3, f2
  sfu.cos f4, f2
  fadd.s f8, f7, f4
  sfu.rcp f4, f8
  sfu.exp2 f5, f2
  fmadd.s f5, f5, f3, f4
  bar.sync

merge:
  cb.wait 1

  // DATA-DEPENDENT LOOP
  cb.add 0
  andi t1, a4, 7
  addi t1, t1, 1
  fcvt.s.w f9, t1
2:
  fmadd.s f5, f5, f1, f9
  mulh t2, a4, a3
  xor a3, a3, t2
  addi t1, t1, -1
  bnez t1, 2b
  cb.wait 0

  // STORES ACROSS LINES
  la s1, results
  slli t0, a0, 3
  add s1, s1, t0
  fsw f5, 64(s1)
  sw a3, 68(s1)
  la t1, halves
  slli t0, a0, 1
  add t1, t1, t0
  sh a5, 2(t1)
  bar.sync

  // SUM OF SHARED COUNTERS
  bnez a0, 4f
  li t1, 0
  li t2, 0
3:
  lds.w t0, 0(t1)
  add t2, t2, t0
  addi t1, t1, 4
  li t0, 128
  bne t1, t0, 3b
  la t1, counter_sum
  sw t2, 0(t1)
4:
  slli t0, a1, 2
  lds.w t1, 0(t0)
  lds.w t2, 128(t0)
  la t0, counters
  slli s0, a0, 3
  add t0, t0, s0
  sw t1, 0(t0)
  sw t2, 4(t0)
  exit

  .bss
  .align 7
source:
  .space 65536 + 192
results:
  .space 8 * MIX_THREADS + 128
halves:
  .space 2 * MIX_THREADS + 128
counters:
  .space 8 * MIX_THREADS
  .align 7
counter_sum:
  .word 0
  .align 7
atomic_sum:
  .word 0

  sct_fill source, 65536 + 192, 97
  sct_launch kernel, 0, MIX_THREADS, 32, 1024
  sct_expect_done 0, 0
  sct_expect_word counter_sum, MIX_THREADS
  sct_expect_word atomic_sum, MIX_THREADS / 8 * 36
