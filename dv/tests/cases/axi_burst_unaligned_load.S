# classes: int,mem,axi
# unit-stride loads whose element groups do not start on a word: the words two groups share are read
# whole inside the run, so each run is one burst and only its end words are 4-byte reads
#include "tb.inc"
  tb_start
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  vid.v v8
  vadd.vi v8, v8, 1
  li s0, 0x80096000
  vse64.v v8, (s0)
  li s1, 0x80097000
  vse64.v v8, (s1)
  fence

  # bytes 0x004 to 0x083: half, 15 words, half
  li s2, 0x80096004
  li t0, 32
  vsetvli x0, t0, e32, m2, ta, ma
  vle32.v v16, (s2)
  vmv.x.s a0, v16
  tb_check a0, 0, 1
  li t0, 31
  vsetvli x0, t0, e32, m2, ta, ma
  vslidedown.vx v20, v16, t0
  vmv.x.s a0, v20
  tb_check a0, 0x0000000000000011, 2

  # bytes 0x102 to 0x141 with 16-bit elements: word 0x100 holds bytes of both halves, so the run
  # is 8 words from 0x100 and only word 0x140 is a half
  li s2, 0x80096102
  li t0, 32
  vsetvli x0, t0, e16, m1, ta, ma
  vle16.v v17, (s2)

  # across the page: 0x0ff4 to 0x1013, the shared words 0x0ff8 and 0x1008 read whole
  li s3, 0x80096ff4
  li t0, 8
  vsetvli x0, t0, e32, m1, ta, ma
  vle32.v v18, (s3)
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "axi_window 0x80096000 0x1000\n"
  .ascii "aw 0x80096000 7 4\n"
  .ascii "aw 0x80096080 7 4\n"
  .ascii "aw 0x80096100 7 4\n"
  .ascii "aw 0x80096180 7 4\n"
  .ascii "ar 0x80096004 0 2\n"
  .ascii "ar 0x80096008 7 4\n"
  .ascii "ar 0x80096080 0 2\n"
  .ascii "ar 0x80096100 3 4\n"
  .ascii "ar 0x80096140 0 2\n"
  .ascii "ar 0x80096ff4 0 2\n"
  .ascii "ar 0x80096ff8 0 3\n"
  .ascii "axi_window 0x80097000 0x1000\n"
  .ascii "aw 0x80097000 7 4\n"
  .ascii "aw 0x80097080 7 4\n"
  .ascii "aw 0x80097100 7 4\n"
  .ascii "aw 0x80097180 7 4\n"
  .ascii "ar 0x80097000 0 4\n"
  .ascii "ar 0x80097010 0 2\n"
