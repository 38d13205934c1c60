#include "sct.inc"

// Each warp caches its data line, takes a lock with amoswap.w.aq and at once runs an amoadd.w on
// a counter in another line, then loads the data line again. The harness writes a word of the
// data line 39 cycles after the first request to the warp's lock line, one cycle before the
// earliest response (atomic latency 40), so the write lands before the amoswap is answered and
// the final load must see it. A second round does the same with amoadd.w.aq behind the
// amoswap.w.aq, so a warp asks for two fences in a row. CTA 0 has one warp, so its data line is
// still cached at the write. CTA 1 has eight warps, which ask for up to sixteen fences at once.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_LANE
  sct.id a1, SCT_ID_WARP
  sct.id a2, SCT_ID_CTA
  add t0, a2, a1
  slli t0, t0, 7
  slli t1, a0, 2
  add t0, t0, t1
  la s0, data
  add s0, s0, t0
  la s1, locks
  add s1, s1, t0
  la a5, counters
  add a5, a5, t1
  li t2, 1

  // FIRST ROUND: AMOSWAP.AQ, AMOADD
  lw a3, 0(s0)
  amoswap.w.aq a4, t2, (s1)
  amoadd.w a4, t2, (a5)
  lw a4, 0(s0)
  la t1, results
  add t1, t1, t0
  sw a4, 0(t1)

  // SECOND ROUND: AMOSWAP.AQ, AMOADD.AQ
  li t1, 16 * 128
  add s0, s0, t1
  add s1, s1, t1
  lw a3, 0(s0)
  amoswap.w.aq a4, t2, (s1)
  amoadd.w.aq a4, t2, (a5)
  lw a4, 0(s0)
  la t1, results + 16 * 128
  add t1, t1, t0
  sw a4, 0(t1)
  exit

  .bss
  .align 7
data:
  .space 32 * 128
locks:
  .space 32 * 128
counters:
  .space 128
results:
  .space 32 * 128

  sct_fill data, 32 * 128, 31
  .set k, 0
  .rept 9
  sct_poke_on_atomic locks + 128 * k, 39, data + 128 * k + 4 * (k + 3), 0xACC00000 + k
  sct_expect_word results + 128 * k + 4 * (k + 3), 0xACC00000 + k
  sct_poke_on_atomic locks + 128 * (16 + k), 39, data + 128 * (16 + k) + 4 * (k + 5), 0xACD00000 + k
  sct_expect_word results + 128 * (16 + k) + 4 * (k + 5), 0xACD00000 + k
  .set k, k + 1
  .endr
  sct_launch kernel, 0, 32, 32
  sct_phase
  sct_launch kernel, 1, 256, 32
  sct_expect_done 0, 0
  sct_expect_done 1, 0
