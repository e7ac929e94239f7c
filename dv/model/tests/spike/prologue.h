// x28 to x31 belong to the trap handler
  .macro ALY_START
  .globl _start
_start:
  li t0, 0x2600
  csrs mstatus, t0
  la t0, aly_trap
  csrw mtvec, t0
  .endm

  .macro ALY_END
  la t0, tohost
  li t1, 1
  sd t1, 0(t0)
1:
  j 1b
  .align 2
aly_trap:
  csrr x28, mepc
  csrr x31, mcause
  csrr x30, mtval
  csrr x29, vstart
  csrwi vstart, 0
  addi x28, x28, 4
  csrw mepc, x28
  mret
  .section .tohost, "aw"
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0
  .endm
