# classes: int,mem
# standalone: no
# runs after a reset under traffic; its first vector instruction is offered in the first cycle after reset
  .section .text.init
  .globl _start
_start:
  vsetivli x0, 16, e32, m1, ta, ma
  la t0, area
  vle32.v v1, (t0)
  vadd.vi v2, v1, 7
  vse32.v v2, (t0)
  vle32.v v3, (t0)
  li t0, 1
  la t1, tohost
  sd t0, 0(t1)
1:
  j 1b
  .section .tohost, "aw"
  .align 6
  .globl tohost
tohost: .dword 0
  .section .tcm, "aw"
area:
  .rept 64
  .dword 0x0000000100000002
  .endr
  .section .tbcfg
  .ascii "check 0x1001c000 0x1000\n"
