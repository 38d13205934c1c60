#include "sct.inc"

// ECALL, EBREAK, an illegal register, an unknown CSR and a dynamic rounding mode above 4, one CTA each.
  .section .text.kernel
  .globl kernel
kernel:
  sct.id a1, SCT_ID_CTA
  li t0, 1
  beq a1, t0, do_ebreak
  li t0, 2
  beq a1, t0, do_register
  li t0, 3
  beq a1, t0, do_csr
  li t0, 4
  beq a1, t0, do_frm
  ecall
do_ebreak:
  ebreak
do_register:
  addi x5, x0, 1
  addi x6, x5, 1
do_csr:
  csrr t0, cycle
do_frm:
  fsrmi 5
  fadd.s f1, f2, f3
  exit

  sct_launch kernel, 0, 32, 32
  sct_launch kernel, 1, 32, 32
  sct_launch kernel, 2, 32, 8
  sct_expect_done 2, 1, 2
  sct_launch kernel, 3, 32, 32
  sct_launch kernel, 4, 32, 32
  sct_expect_done 0, 1, 11
  sct_expect_done 1, 1, 12
  sct_expect_done 3, 1, 1
  sct_expect_done 4, 1, 1
