# classes: int,mem,axi
# standalone: no
# runs after a reset under AXI traffic; its first vector instruction, offered in the first cycle after
# reset, is a whole-register load from the AXI target, which reset's vill does not make illegal, and
# the accesses after it read and write both the target and the TCM
  .section .text.init
  .globl _start
_start:
  la t0, remote
  vl1re64.v v1, (t0)
  addi a7, t0, 64
  vs1r.v v1, (a7)
  vsetivli x0, 8, e64, m1, ta, ma
  addi a7, t0, 64
  vle64.v v2, (a7)
  vadd.vi v3, v2, 3
  la t1, area
  vse64.v v3, (t1)
  li t2, 16
  vlse64.v v4, (t0), t2
  addi a7, t0, 128
  vse64.v v4, (a7)
  vle64.v v5, (t1)
  addi a7, t1, 64
  vse64.v v5, (a7)
  li t0, 1
  la t1, tohost
  sd t0, 0(t1)
1:
  j 1b
  .section .tohost, "aw"
  .align 6
  .globl tohost
tohost: .dword 0
  .section .l2data, "aw"
  .align 6
remote:
  .set n, 0
  .rept 32
  .dword 0x7100000000000017 + n * 0x0000010000000100
  .set n, n + 1
  .endr
  .section .tcm, "aw"
area:
  .rept 32
  .dword 0
  .endr
  .section .tbcfg
  .ascii "check 0x1001c000 0x1000\n"
