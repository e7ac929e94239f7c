# classes: int,mem,axi,mask
# masked unit-stride runs to the AXI manager: a masked-off stretch of a word or more ends a burst and is
# never read or written, a word with active bytes in one half only is read as a 4-byte transfer, and no
# strobe is set for a byte of an inactive element
#include "tb.inc"
  tb_start
  li t0, 512
  vsetvli x0, t0, e8, m8, ta, ma
  vid.v v16
  vadd.vi v16, v16, 5
  la t1, masks
  vsetivli x0, 1, e64, m1, ta, ma
  vle64.v v0, (t1)

  # elements 0 to 7, 16 to 23 and 32 to 47 of 48: bursts of 4, 4 and 8 beats
  li s0, 0x800a0000
  li t0, 48
  vsetvli x0, t0, e64, m8, ta, mu
  vsll.vi v24, v16, 2
  vse64.v v24, (s0), v0.t
  vle64.v v8, (s0), v0.t

  # halfwords from byte 6: the first word's active bytes lie in its upper half
  li s1, 0x800a1006
  vsetivli x0, 8, e16, m1, ta, ma
  vse16.v v16, (s1)
  vle16.v v1, (s1)

  # every other byte active: eight words, each with a byte in both halves
  li s2, 0x800a2000
  addi t1, t1, 8
  vsetivli x0, 1, e64, m1, ta, ma
  vle64.v v0, (t1)
  li t0, 64
  vsetvli x0, t0, e8, m4, ta, mu
  vse8.v v16, (s2), v0.t
  vle8.v v4, (s2), v0.t

  ld a0, 0(s2)
  ld a1, 0x80(s0)
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .align 3
masks:
  .dword 0x0000ffff00ff00ff
  .dword 0x5555555555555555
  .section .tbcfg
  .ascii "axi_burst_beats 8\n"
  .ascii "axi_window 0x800a0000 0x10000\n"
  .ascii "aw 0x800a0000 3 4\n"
  .ascii "aw 0x800a0080 3 4\n"
  .ascii "aw 0x800a0100 7 4\n"
  .ascii "ar 0x800a0000 3 4\n"
  .ascii "ar 0x800a0080 3 4\n"
  .ascii "ar 0x800a0100 7 4\n"
  .ascii "aw 0x800a1000 1 4\n"
  .ascii "ar 0x800a1004 0 2\n"
  .ascii "ar 0x800a1008 1 4\n"
  .ascii "aw 0x800a2000 3 4\n"
  .ascii "ar 0x800a2000 3 4\n"
