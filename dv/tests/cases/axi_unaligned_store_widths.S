# classes: int,mem,axi
# unit-stride stores to the AXI manager whose groups do not start on a word, at each element width: the
# word two groups share is one beat slot, so every run goes out in the bursts of an aligned run over the
# same words, and the shared words hold the bytes of both groups
#include "tb.inc"
  tb_start
  li t0, 512
  vsetvli x0, t0, e8, m8, ta, ma
  vid.v v16
  vadd.vi v16, v16, 1

  # bytes from 0x03, vl 100: 13 words in one burst, shared words 0x20, 0x40 and 0x60
  li s0, 0x800a0003
  li t0, 100
  vsetvli x0, t0, e8, m8, ta, ma
  vse8.v v16, (s0)

  # halfwords from 0x06, vl 40: 11 words in one burst
  li s1, 0x800a1006
  li t0, 40
  vsetvli x0, t0, e16, m8, ta, ma
  vse16.v v16, (s1)

  # words from 0x0c, vl 32: 15 words from an odd word, then the last two in one beat
  li s2, 0x800a200c
  li t0, 32
  vsetvli x0, t0, e32, m8, ta, ma
  vse32.v v16, (s2)

  # doublewords from an odd word share no word: 15 words, then 9
  li s3, 0x800a3008
  li t0, 24
  vsetvli x0, t0, e64, m8, ta, ma
  vse64.v v16, (s3)

  # bytes from 0x01, vl 256: two full bursts, the second starting with a shared word, then one byte
  li s4, 0x800a4001
  li t0, 256
  vsetvli x0, t0, e8, m8, ta, ma
  vse8.v v16, (s4)
  fence

  ld a0, 0x1d(s0)
  tb_check a0, 0x2524232221201f1e, 1
  ld a0, 0x3d(s0)
  tb_check a0, 0x4544434241403f3e, 2
  ld a0, 0x1a(s1)
  tb_check a0, 0x2221201f1e1d1c1b, 3
  ld a0, 0x3a(s1)
  tb_check a0, 0x4241403f3e3d3c3b, 4
  ld a0, 0x1c(s2)
  tb_check a0, 0x24232221201f1e1d, 5
  ld a0, 0x5c(s2)
  tb_check a0, 0x64636261605f5e5d, 6
  ld a0, 0x7f(s4)
  tb_check a0, 0x8786858483828180, 7
  ld a0, 0xdf(s4)
  tb_check a0, 0xe7e6e5e4e3e2e1e0, 8
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "axi_burst_beats 8\n"
  .ascii "axi_window 0x800a0000 0x5000\n"
  .ascii "aw 0x800a0000 6 4\n"
  .ascii "aw 0x800a1000 5 4\n"
  .ascii "aw 0x800a2008 7 4\n"
  .ascii "aw 0x800a2080 0 4\n"
  .ascii "aw 0x800a3008 7 4\n"
  .ascii "aw 0x800a3080 4 4\n"
  .ascii "aw 0x800a4000 7 4\n"
  .ascii "aw 0x800a4080 7 4\n"
  .ascii "aw 0x800a4100 0 3\n"
