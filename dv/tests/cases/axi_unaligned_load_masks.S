# classes: int,mem,axi,mask
# masked unit-stride AXI loads whose groups do not start on a word: a shared word with only one copy
# active, with neither, with both copies in one half or in different halves, alternate elements, a group
# wholly masked off, and loads ending on either copy; each gives the reads of the words it touches
#include "tb.inc"
  tb_start
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  vid.v v8
  li t1, 0x0807060504030201
  vmul.vx v8, v8, t1
  vadd.vx v8, v8, t1
  li s0, 0x80710000
  vse64.v v8, (s0)
  li s0, 0x80710200
  vse64.v v8, (s0)
  li s0, 0x80710400
  vse64.v v8, (s0)
  li s0, 0x80710600
  vse64.v v8, (s0)
  fence
  la s8, masks

  # element 8 off: the tail copy of word 0x20 alone is a half of its own
  ld t1, 0(s8)
  vsetivli x0, 1, e64, m1, ta, ma
  vmv.s.x v0, t1
  li s0, 0x80710004
  li t0, 16
  vsetvli x0, t0, e32, m1, ta, mu
  vle32.v v16, (s0), v0.t

  # element 7 off: the repeat of word 0x60 alone
  ld t1, 8(s8)
  vsetivli x0, 1, e64, m1, ta, ma
  vmv.s.x v0, t1
  li s0, 0x80710044
  li t0, 16
  vsetvli x0, t0, e32, m1, ta, mu
  vle32.v v16, (s0), v0.t

  # elements 7 and 8 off: word 0xa0 is not read, two runs
  ld t1, 16(s8)
  vsetivli x0, 1, e64, m1, ta, ma
  vmv.s.x v0, t1
  li s0, 0x80710084
  li t0, 16
  vsetvli x0, t0, e32, m1, ta, mu
  vle32.v v16, (s0), v0.t

  # elements 7 and 8 alone: both copies of word 0xe0 in one 8-byte read
  ld t1, 24(s8)
  vsetivli x0, 1, e64, m1, ta, ma
  vmv.s.x v0, t1
  li s0, 0x807100c4
  li t0, 16
  vsetvli x0, t0, e32, m1, ta, mu
  vle32.v v16, (s0), v0.t

  # both copies in the lower half of word 0x120: one 4-byte read for both
  ld t1, 32(s8)
  vsetivli x0, 1, e64, m1, ta, ma
  vmv.s.x v0, t1
  li s0, 0x80710102
  li t0, 32
  vsetvli x0, t0, e16, m1, ta, mu
  vle16.v v16, (s0), v0.t

  # both copies in the upper half of word 0x220: one 4-byte read for both
  ld t1, 40(s8)
  vsetivli x0, 1, e64, m1, ta, ma
  vmv.s.x v0, t1
  li s0, 0x80710206
  li t0, 64
  vsetvli x0, t0, e8, m1, ta, mu
  vle8.v v16, (s0), v0.t

  # a half in each copy of word 0x320 makes it whole
  ld t1, 48(s8)
  vsetivli x0, 1, e64, m1, ta, ma
  vmv.s.x v0, t1
  li s0, 0x80710302
  li t0, 32
  vsetvli x0, t0, e16, m1, ta, mu
  vle16.v v16, (s0), v0.t

  # alternate halfwords from 0x406
  ld t1, 56(s8)
  vsetivli x0, 1, e64, m1, ta, ma
  vmv.s.x v0, t1
  li s0, 0x80710406
  li t0, 64
  vsetvli x0, t0, e16, m2, ta, mu
  vle16.v v16, (s0), v0.t

  # group 1 wholly off: the tail copy of word 0x520 is a half, word 0x540 starts a run
  ld t1, 64(s8)
  vsetivli x0, 1, e64, m1, ta, ma
  vmv.s.x v0, t1
  li s0, 0x80710504
  li t0, 32
  vsetvli x0, t0, e32, m2, ta, mu
  vle32.v v16, (s0), v0.t

  # the load ends on the tail copy
  li s0, 0x80710604
  li t0, 8
  vsetvli x0, t0, e32, m1, ta, mu
  vle32.v v16, (s0)

  # the load ends on the repeat
  li s0, 0x80710704
  li t0, 9
  vsetvli x0, t0, e32, m1, ta, mu
  vle32.v v16, (s0)

  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .align 3
masks:
  .dword 0xfeff
  .dword 0xff7f
  .dword 0xfe7f
  .dword 0x180
  .dword 0xfff9ffff
  .dword 0xffffffffc3ffffff
  .dword 0xfffeffff
  .dword 0x5555555555555555
  .dword 0xffff00ff
  .section .tbcfg
  .ascii "axi_window 0x80710000 0x1000\n"
  .ascii "aw 0x80710000 7 4\n"
  .ascii "aw 0x80710080 7 4\n"
  .ascii "aw 0x80710100 7 4\n"
  .ascii "aw 0x80710180 7 4\n"
  .ascii "aw 0x80710200 7 4\n"
  .ascii "aw 0x80710280 7 4\n"
  .ascii "aw 0x80710300 7 4\n"
  .ascii "aw 0x80710380 7 4\n"
  .ascii "aw 0x80710400 7 4\n"
  .ascii "aw 0x80710480 7 4\n"
  .ascii "aw 0x80710500 7 4\n"
  .ascii "aw 0x80710580 7 4\n"
  .ascii "aw 0x80710600 7 4\n"
  .ascii "aw 0x80710680 7 4\n"
  .ascii "aw 0x80710700 7 4\n"
  .ascii "aw 0x80710780 7 4\n"
  .ascii "ar 0x80710004 0 2\n"
  .ascii "ar 0x80710008 1 4\n"
  .ascii "ar 0x80710020 0 2\n"
  .ascii "ar 0x80710028 1 4\n"
  .ascii "ar 0x80710040 0 2\n"
  .ascii "ar 0x80710044 0 2\n"
  .ascii "ar 0x80710048 1 4\n"
  .ascii "ar 0x80710064 0 2\n"
  .ascii "ar 0x80710068 1 4\n"
  .ascii "ar 0x80710080 0 2\n"
  .ascii "ar 0x80710084 0 2\n"
  .ascii "ar 0x80710088 1 4\n"
  .ascii "ar 0x807100a8 1 4\n"
  .ascii "ar 0x807100c0 0 2\n"
  .ascii "ar 0x807100e0 0 3\n"
  .ascii "ar 0x80710100 1 4\n"
  .ascii "ar 0x80710120 0 2\n"
  .ascii "ar 0x80710128 1 4\n"
  .ascii "ar 0x80710140 0 2\n"
  .ascii "ar 0x80710204 0 2\n"
  .ascii "ar 0x80710208 1 4\n"
  .ascii "ar 0x80710224 0 2\n"
  .ascii "ar 0x80710228 2 4\n"
  .ascii "ar 0x80710300 3 4\n"
  .ascii "ar 0x80710340 0 2\n"
  .ascii "ar 0x80710404 0 2\n"
  .ascii "ar 0x80710408 7 4\n"
  .ascii "ar 0x80710480 0 2\n"
  .ascii "ar 0x80710504 0 2\n"
  .ascii "ar 0x80710508 1 4\n"
  .ascii "ar 0x80710520 0 2\n"
  .ascii "ar 0x80710544 0 2\n"
  .ascii "ar 0x80710548 3 4\n"
  .ascii "ar 0x80710580 0 2\n"
  .ascii "ar 0x80710604 0 2\n"
  .ascii "ar 0x80710608 1 4\n"
  .ascii "ar 0x80710620 0 2\n"
  .ascii "ar 0x80710704 0 2\n"
  .ascii "ar 0x80710708 2 4\n"
