# classes: int,mem,axi,mask
# masked unit-stride stores to the AXI manager whose groups do not start on a word: a shared word with
# only one of its two copies active, with neither, a run of the shared word alone, alternate elements, a
# store ending on either copy and a group wholly masked off; each gives the bursts of the words it writes
#include "tb.inc"
  tb_start
  li t0, 512
  vsetvli x0, t0, e8, m8, ta, ma
  vid.v v16
  vadd.vi v16, v16, 7
  la s8, masks

  # element 8 off: the first copy of word 0x20 alone, one burst
  li s0, 0x800b0004
  ld t1, 0(s8)
  vsetivli x0, 16, e32, m4, ta, mu
  vmv.s.x v0, t1
  vse32.v v16, (s0), v0.t

  # element 7 off: the repeat of word 0x20 alone, one burst
  li s0, 0x800b1004
  ld t1, 8(s8)
  vmv.s.x v0, t1
  vse32.v v16, (s0), v0.t

  # elements 7 and 8 off: word 0x20 is not written, two runs
  li s0, 0x800b2004
  ld t1, 16(s8)
  vmv.s.x v0, t1
  vse32.v v16, (s0), v0.t

  # elements 7 and 8 alone: one 8-byte write of both copies
  li s0, 0x800b3004
  ld t1, 24(s8)
  vmv.s.x v0, t1
  vse32.v v16, (s0), v0.t

  # alternate halfwords from 0x06
  li s0, 0x800b4006
  ld t1, 32(s8)
  vmv.s.x v0, t1
  li t0, 32
  vsetvli x0, t0, e16, m4, ta, mu
  vse16.v v16, (s0), v0.t

  # the store ends on the first copy, then on the repeat
  li s0, 0x800b5004
  vsetivli x0, 8, e32, m4, ta, ma
  vse32.v v16, (s0)
  li s0, 0x800b6004
  vsetivli x0, 9, e32, m4, ta, ma
  vse32.v v16, (s0)

  # group 1 wholly off: the run ends at the first copy of word 0x20, the next starts at word 0x40
  li s0, 0x800b7004
  ld t1, 40(s8)
  li t0, 32
  vsetvli x0, t0, e32, m8, ta, mu
  vmv.s.x v0, t1
  vse32.v v16, (s0), v0.t
  fence

  li s0, 0x800b3020
  ld a0, 0(s0)
  tb_check a0, 0x2a29282726252423, 1
  li s0, 0x800b6020
  ld a0, 0(s0)
  tb_check a0, 0x2a29282726252423, 2
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .align 3
masks:
  .dword 0xfeff
  .dword 0xff7f
  .dword 0xfe7f
  .dword 0x0180
  .dword 0x55555555
  .dword 0xffff00ff
  .section .tbcfg
  .ascii "axi_burst_beats 8\n"
  .ascii "axi_window 0x800b0000 0x8000\n"
  .ascii "aw 0x800b0000 4 4\n"
  .ascii "aw 0x800b1000 4 4\n"
  .ascii "aw 0x800b2000 1 4\n"
  .ascii "aw 0x800b2028 2 4\n"
  .ascii "aw 0x800b3020 0 3\n"
  .ascii "aw 0x800b4000 4 4\n"
  .ascii "aw 0x800b5000 2 4\n"
  .ascii "aw 0x800b6000 2 4\n"
  .ascii "aw 0x800b7000 2 4\n"
  .ascii "aw 0x800b7040 4 4\n"
