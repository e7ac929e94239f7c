# classes: int,mem,axi,seg,stride,idx,mask
# spike: no
# Segment stores to AXI send every active field as a single transfer of the element size, in
# field order, never a word with the strobes of several fields: unit-stride, strided and
# ordered indexed forms at EEW 8 to 64 with two to eight fields and masks, and stores whose
# segments lie on both sides of the start and of the end of the TCM, some across them. Their
# TCM words are still written whole. The AXI targets next to the TCM lie outside the memory
# that Spike is given
#include "tb.inc"

  .equ L2, 0x80140000
  .equ EDGE, 0x0ffff000

  tb_start
  li t0, 256
  vsetvli x0, t0, e8, m8, ta, mu
  vid.v v8
  vadd.vi v16, v8, 7
  vsll.vi v16, v16, 1

  # two byte fields of one segment
  vsetivli x0, 1, e8, m1, ta, mu
  li s1, L2 + 0x100
  vsseg2e8.v v8, (s1)

  # three 16-bit fields, segments 0 and 2 active
  li t0, 5
  vsetivli x0, 1, e8, m1, ta, mu
  vmv.s.x v0, t0
  vsetivli x0, 3, e16, m1, ta, mu
  li s1, L2 + 0x200
  vsseg3e16.v v8, (s1), v0.t

  # five 32-bit fields, two beats a segment
  vsetivli x0, 2, e32, m1, ta, mu
  li s1, L2 + 0x300
  vsseg5e32.v v8, (s1)

  # eight byte fields in one word, segment 1 alone active
  li t0, 2
  vsetivli x0, 1, e8, m1, ta, mu
  vmv.s.x v0, t0
  vsetivli x0, 2, e8, m1, ta, mu
  li s1, L2 + 0x400
  vsseg8e8.v v8, (s1), v0.t

  # strided, two 64-bit fields
  vsetivli x0, 2, e64, m1, ta, mu
  li s1, L2 + 0x500
  li s2, 48
  vssseg2e64.v v8, (s1), s2

  # ordered indexed, two 16-bit fields
  vsetivli x0, 3, e16, m1, ta, mu
  li t0, 0x40
  vmv.v.x v4, t0
  li t0, 0x10
  vslide1up.vx v5, v4, t0
  li t0, 0x80
  vslide1up.vx v4, v5, t0
  li s1, L2 + 0x600
  vsoxseg2ei16.v v8, (s1), v4

  # strided, three byte fields at a stride of 5, segments 1 and 3 masked off
  li t0, 0x35
  vsetivli x0, 1, e8, m1, ta, mu
  vmv.s.x v0, t0
  vsetivli x0, 6, e8, m1, ta, mu
  li s1, L2 + 0x700
  li s2, 5
  vssseg3e8.v v16, (s1), s2, v0.t

  # unit-stride, four byte fields from just below the TCM base: segment 2 lies across it
  vsetivli x0, 4, e8, m1, ta, mu
  li s1, 0x0ffffff6
  vsseg4e8.v v16, (s1)

  # strided, two 32-bit fields: two segments below the TCM base, two in it
  vsetivli x0, 4, e32, m1, ta, mu
  li s1, 0x0ffffff0
  li s2, 8
  vssseg2e32.v v8, (s1), s2

  # three 16-bit fields across the TCM base, segment 1 off
  li t0, 5
  vsetivli x0, 1, e8, m1, ta, mu
  vmv.s.x v0, t0
  vsetivli x0, 3, e16, m1, ta, mu
  li s1, 0x0fffff7c
  li s2, 0x40
  vssseg3e16.v v8, (s1), s2, v0.t

  # three byte fields up to the end of the TCM, segments 2 and 3 past it
  vsetivli x0, 4, e8, m1, ta, mu
  li s1, 0x1001fffa
  vsseg3e8.v v8, (s1)

  # strided, three 16-bit fields, segment 0 across the end of the TCM
  vsetivli x0, 2, e16, m1, ta, mu
  li s1, 0x1001fffc
  li s2, 0x10
  vssseg3e16.v v8, (s1), s2

  # read back through the loads, whose wider reads stay
  vsetivli x0, 8, e8, m1, ta, mu
  li s1, 0x0ffffff6
  vlseg4e8.v v24, (s1)
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "axi_window 0x80140000 0x1000\n"
  .ascii "aw 0x80140100 0 0\n"
  .ascii "aw 0x80140101 0 0\n"
  .ascii "aw 0x80140200 0 1\n"
  .ascii "aw 0x80140202 0 1\n"
  .ascii "aw 0x80140204 0 1\n"
  .ascii "aw 0x8014020c 0 1\n"
  .ascii "aw 0x8014020e 0 1\n"
  .ascii "aw 0x80140210 0 1\n"
  .ascii "aw 0x80140300 0 2\n"
  .ascii "aw 0x80140304 0 2\n"
  .ascii "aw 0x80140308 0 2\n"
  .ascii "aw 0x8014030c 0 2\n"
  .ascii "aw 0x80140310 0 2\n"
  .ascii "aw 0x80140314 0 2\n"
  .ascii "aw 0x80140318 0 2\n"
  .ascii "aw 0x8014031c 0 2\n"
  .ascii "aw 0x80140320 0 2\n"
  .ascii "aw 0x80140324 0 2\n"
  .ascii "aw 0x80140408 0 0\n"
  .ascii "aw 0x80140409 0 0\n"
  .ascii "aw 0x8014040a 0 0\n"
  .ascii "aw 0x8014040b 0 0\n"
  .ascii "aw 0x8014040c 0 0\n"
  .ascii "aw 0x8014040d 0 0\n"
  .ascii "aw 0x8014040e 0 0\n"
  .ascii "aw 0x8014040f 0 0\n"
  .ascii "aw 0x80140500 0 3\n"
  .ascii "aw 0x80140508 0 3\n"
  .ascii "aw 0x80140530 0 3\n"
  .ascii "aw 0x80140538 0 3\n"
  .ascii "aw 0x80140680 0 1\n"
  .ascii "aw 0x80140682 0 1\n"
  .ascii "aw 0x80140610 0 1\n"
  .ascii "aw 0x80140612 0 1\n"
  .ascii "aw 0x80140640 0 1\n"
  .ascii "aw 0x80140642 0 1\n"
  .ascii "aw 0x80140700 0 0\n"
  .ascii "aw 0x80140701 0 0\n"
  .ascii "aw 0x80140702 0 0\n"
  .ascii "aw 0x8014070a 0 0\n"
  .ascii "aw 0x8014070b 0 0\n"
  .ascii "aw 0x8014070c 0 0\n"
  .ascii "aw 0x80140714 0 0\n"
  .ascii "aw 0x80140715 0 0\n"
  .ascii "aw 0x80140716 0 0\n"
  .ascii "aw 0x80140719 0 0\n"
  .ascii "aw 0x8014071a 0 0\n"
  .ascii "aw 0x8014071b 0 0\n"
  .ascii "axi_window 0x0ffff000 0x1000\n"
  .ascii "aw 0x0ffffff6 0 0\n"
  .ascii "aw 0x0ffffff7 0 0\n"
  .ascii "aw 0x0ffffff8 0 0\n"
  .ascii "aw 0x0ffffff9 0 0\n"
  .ascii "aw 0x0ffffffa 0 0\n"
  .ascii "aw 0x0ffffffb 0 0\n"
  .ascii "aw 0x0ffffffc 0 0\n"
  .ascii "aw 0x0ffffffd 0 0\n"
  .ascii "aw 0x0ffffffe 0 0\n"
  .ascii "aw 0x0fffffff 0 0\n"
  .ascii "aw 0x0ffffff0 0 2\n"
  .ascii "aw 0x0ffffff4 0 2\n"
  .ascii "aw 0x0ffffff8 0 2\n"
  .ascii "aw 0x0ffffffc 0 2\n"
  .ascii "aw 0x0fffff7c 0 1\n"
  .ascii "aw 0x0fffff7e 0 1\n"
  .ascii "aw 0x0fffff80 0 1\n"
  .ascii "aw 0x0ffffffc 0 1\n"
  .ascii "aw 0x0ffffffe 0 1\n"
  .ascii "ar 0x0ffffff6 0 1\n"
  .ascii "ar 0x0ffffff8 0 1\n"
  .ascii "ar 0x0ffffff8 0 3\n"
  .ascii "ar 0x0ffffffe 0 1\n"
  .ascii "axi_window 0x10020000 0x1000\n"
  .ascii "aw 0x10020000 0 0\n"
  .ascii "aw 0x10020001 0 0\n"
  .ascii "aw 0x10020002 0 0\n"
  .ascii "aw 0x10020003 0 0\n"
  .ascii "aw 0x10020004 0 0\n"
  .ascii "aw 0x10020005 0 0\n"
  .ascii "aw 0x10020000 0 1\n"
  .ascii "aw 0x1002000c 0 1\n"
  .ascii "aw 0x1002000e 0 1\n"
  .ascii "aw 0x10020010 0 1\n"
