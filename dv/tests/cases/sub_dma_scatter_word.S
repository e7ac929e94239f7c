# classes: int,mem,idx,seg
# spike: no
# a subordinate write of the upper half of a word, started 0 to 7 cycles after the vector side is
# granted that word, while an ordered byte scatter, an unordered halfword scatter or a two-field
# segment store writes the lower half of the same word. The halves do not overlap, so every order
# gives the same word, and a stale base written by either side shows in the final compare
#include "tb.inc"
  .equ DMA_DATA, 0x8899aabbccddeeff

  .macro dma_then store, code
  slli t1, s2, 48
  li t2, 0xf0ull << 40
  or t1, t1, t2
  or t1, t1, s1
  sd t1, 0x30(s8)
  ld s4, 0x50(s8)
  \store
.Lwait\@:
  ld t1, 0x50(s8)
  beq t1, s4, .Lwait\@
  .endm

  tb_start
  li s1, TCM + 0x13000
  li s8, TB_CTRL
  li t1, DMA_DATA
  sd t1, 0x28(s8)
  la t0, offsets
  vsetivli x0, 4, e8, m1, ta, mu
  vle8.v v4, (t0)
  vid.v v8
  vadd.vi v8, v8, 1
  vsetivli x0, 2, e16, m1, ta, mu
  vadd.vv v5, v4, v4
  vid.v v9
  vadd.vi v9, v9, 3
  li s2, 0
  li s3, 8
1:
  vsetivli x0, 4, e8, m1, ta, mu
  dma_then "vsoxei8.v v8, (s1), v4"
  addi s1, s1, 8
  vsetivli x0, 2, e16, m1, ta, mu
  dma_then "vsuxei8.v v9, (s1), v5"
  addi s1, s1, 8
  vsetivli x0, 2, e8, m1, ta, mu
  dma_then "vsseg2e8.v v8, (s1)"
  addi s1, s1, 64
  addi s2, s2, 1
  blt s2, s3, 1b
  fence

  # the words read back through the vector side
  li s1, TCM + 0x13000
  vsetivli x0, 8, e64, m1, ta, mu
  vle64.v v12, (s1)
  vmv.x.s a0, v12
  tb_check a0, 0x8899aabb04030201, 10
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
offsets: .byte 0, 1, 2, 3
