# classes: int,mem,axi,vstart
# unit-stride stores to the AXI manager whose groups do not start on a word, where a shared word meets the
# cut of a burst: as the 16th word of a full burst, from a masked first element and from vstart, so the
# burst waits for the word's repeat; as the last word of a page; as the first word of a page; and a byte
# store with a shared word every four words crossing a page
#include "tb.inc"
  tb_start
  li t0, 512
  vsetvli x0, t0, e8, m8, ta, ma
  vid.v v16
  vadd.vi v16, v16, 11

  # element 0 off: words 0x20 to 0x98 fill a burst whose last word is shared, then four words
  li s0, 0x800c001c
  li t1, -2
  vsetivli x0, 1, e64, m1, ta, ma
  vmv.s.x v0, t1
  li t0, 40
  vsetvli x0, t0, e32, m8, ta, mu
  vse32.v v16, (s0), v0.t

  # shared word 0xff8 at the end of a page
  li s0, 0x800c1fdc
  vsetivli x0, 16, e32, m4, ta, ma
  vse32.v v16, (s0)

  # bytes across a page: 16 words, 16 words, one byte
  li s0, 0x800c2f81
  li t0, 256
  vsetvli x0, t0, e8, m8, ta, ma
  vse8.v v16, (s0)

  # halfwords whose shared word is the first of a page
  li s0, 0x800c4fe2
  li t0, 64
  vsetvli x0, t0, e16, m8, ta, ma
  vse16.v v16, (s0)

  # resumed at element 1: words 0x10 to 0x88, the last one shared
  li s0, 0x800c600c
  li t0, 33
  vsetvli x0, t0, e32, m8, ta, ma
  li t1, 1
  csrw vstart, t1
  vse32.v v16, (s0)
  fence

  li s0, 0x800c1ff8
  ld a0, 0(s0)
  tb_check a0, 0x2e2d2c2b2a292827, 1
  li s0, 0x800c5000
  ld a0, 0(s0)
  tb_check a0, 0x302f2e2d2c2b2a29, 2
  li s0, 0x800c6088
  ld a0, 0(s0)
  tb_check a0, 0x8e8d8c8b8a898887, 3
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "axi_burst_beats 8\n"
  .ascii "axi_window 0x800c0000 0x7000\n"
  .ascii "aw 0x800c0020 7 4\n"
  .ascii "aw 0x800c00a0 1 4\n"
  .ascii "aw 0x800c1fd8 2 4\n"
  .ascii "aw 0x800c2000 1 4\n"
  .ascii "aw 0x800c2f80 7 4\n"
  .ascii "aw 0x800c3000 7 4\n"
  .ascii "aw 0x800c3080 0 3\n"
  .ascii "aw 0x800c4fe0 1 4\n"
  .ascii "aw 0x800c5000 6 4\n"
  .ascii "aw 0x800c6010 7 4\n"
