#include "sct.inc"

// Branches and loops that split each warp on loaded data, around FMA chains whose results are
// stored back, short enough for the synthesized netlist. CTA 2 ends with an ECALL in half of
// its lanes.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a0, SCT_ID_TID
  sct.id a1, SCT_ID_LANE
  sct.id a2, SCT_ID_CTA
  slli t0, a2, 6
  add a3, a0, t0
  la s0, source
  slli t0, a3, 2
  add s0, s0, t0
  la s1, results
  slli t0, a3, 4
  add s1, s1, t0

  // OPERANDS FROM MEMORY
  lw t1, 0(s0)
  andi t2, t1, 0xFF
  fcvt.s.w f1, t2
  srli t2, t1, 8
  andi t2, t2, 0xFF
  fcvt.s.w f2, t2
  la t0, scale
  flw f3, 0(t0)

  // IF/ELSE ON A LOADED BIT
  cb.add 0
  srli t0, t1, 16
  andi t0, t0, 1
  beqz t0, 1f
  fmadd.s f4, f1, f3, f2
  fmsub.s f4, f4, f3, f1
  j 2f
1:
  fnmadd.s f4, f2, f3, f1
  fmadd.s f4, f4, f4, f3
2:
  cb.wait 0
  fsw f4, 0(s1)

  // LOOP WITH A LOADED TRIP COUNT
  cb.add 1
  srli t2, t1, 20
  andi t2, t2, 3
  addi t2, t2, 1
  fmv.s f5, f2
3:
  fmadd.s f5, f5, f3, f1
  addi t2, t2, -1
  bnez t2, 3b
  cb.wait 1
  fsw f5, 4(s1)
  fcvt.w.s t0, f5, rtz
  mul t0, t0, t1
  sw t0, 8(s1)
  frflags t0
  sw t0, 12(s1)

  // ECALL FROM LANES 4 TO 7 OF EVERY 8 IN CTA 2
  li t0, 2
  bne a2, t0, 4f
  andi t0, a1, 4
  beqz t0, 4f
  ecall
4:
  exit

  .data
  .align 4
scale:
  .word 0x3FC00000

  .bss
  .align 7
source:
  .space 4 * 192
results:
  .space 16 * 192

  sct_fill source, 4 * 192, 7
  sct_launch kernel, 0, 64, 32
  sct_launch kernel, 1, 64, 32
  sct_launch kernel, 2, 32, 32
  sct_expect_done 0, 0
  sct_expect_done 1, 0
  sct_expect_done 2, 1, 11
