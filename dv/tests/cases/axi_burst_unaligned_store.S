# classes: int,mem,axi
# a unit-stride store whose element groups do not start on a word: the word shared by two groups is
# one beat slot of the run, so the run is one burst and not a burst per group
#include "tb.inc"
  tb_start
  li t0, 64
  vsetvli x0, t0, e8, m4, ta, ma
  vid.v v16
  vadd.vi v16, v16, 1

  # bytes 0x04 to 0x43: words 0x00 to 0x40, five beats
  li s0, 0x80095004
  vsetivli x0, 16, e32, m1, ta, ma
  vse32.v v16, (s0)
  fence
  ld a0, 28(s0)
  tb_check a0, 0x24232221201f1e1d, 1
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "axi_burst_beats 8\n"
  .ascii "axi_window 0x80095000 0x1000\n"
  .ascii "aw 0x80095000 4 4\n"
