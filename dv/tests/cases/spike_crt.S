  .section .spike_text, "ax"
  .globl _start
_start:
  li t0, 0x1800 | 0x2000
  csrs mstatus, t0
  la t0, sct_spike_trap
  csrw mtvec, t0
  lw t0, -2048 + 28(x0)
  csrw mepc, t0
  .irp n, 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31
  fmv.w.x f\n, x0
  .endr
  csrw fcsr, x0
  .irp n, 1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31
  li x\n, 0
  .endr
  mret

  // The thread's exit is an ebreak; any other trap stores its cause instead of the registers.
  .align 4
sct_spike_trap:
  csrw mscratch, x1
  la x1, sct_spike_dump
  .irp n, 2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31
  sw x\n, 4 * \n(x1)
  .endr
  csrr x2, mscratch
  sw x2, 4(x1)
  .irp n, 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31
  fsw f\n, 128 + 4 * \n(x1)
  .endr
  csrr x2, fcsr
  sw x2, 256(x1)
  csrr x2, mcause
  sw x2, 260(x1)
  csrr x2, mepc
  sw x2, 264(x1)
  li x2, 1
  la x3, tohost
  sw x2, 0(x3)
1:
  j 1b

  .section .spike_dump, "aw"
  .align 6
  .globl sct_spike_dump
sct_spike_dump:
  .space 272
  .globl end_signature
end_signature:
  .align 6
  .globl tohost
tohost:
  .word 0, 0
  .align 6
  .globl fromhost
fromhost:
  .word 0, 0
