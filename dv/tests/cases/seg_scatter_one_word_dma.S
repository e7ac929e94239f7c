# classes: int,mem,idx,seg
# harness: --no-traffic
# spike: no
# vsuxseg3ei32 with vl = 32 and every index 0: fields 0 and 1 of each segment fill word A in bank 0,
# field 2 the low half of word B in bank 1, so every segment writes B partially, each from the copy
# of B that the segment before it writes. The subordinate port writes B whole soon after the vector
# side first reaches it. Its upper half stays, and the lower half holds field 2 of segment 31
# Spike has no model of the subordinate port, so the program does not run there
#include "tb.inc"
  .equ WORD_A, TCM + 0x8000
  .equ WORD_B, TCM + 0x8008
  .equ DMA_DATA, 0x1122334455667788
  tb_start
  li s0, WORD_A
  sd zero, 0(s0)
  sd zero, 8(s0)
  li a1, 32
  vsetvli x0, a1, e32, m2, ta, mu
  vid.v v8
  vadd.vi v10, v8, 8
  vsll.vi v12, v8, 4
  vmv.v.i v16, 0

  li s8, TB_CTRL
  li t1, DMA_DATA
  sd t1, 0x28(s8)
  li t1, WORD_B | (2 << 48)
  sd t1, 0x30(s8)
  vsuxseg3ei32.v v8, (s0), v16
  vsetvli t0, a1, e32, m2, ta, mu
  mv t3, t0
  fence

  # one subordinate write ran
  ld t1, 0x50(s8)
  tb_expect t1, 1, 10

  # segment 31 in word A, field 2 of segment 31 under the subordinate's upper half in word B
  ld t1, 0(s0)
  li t2, (39 << 32) | 31
  tb_expect_reg t1, t2, 11
  ld t1, 8(s0)
  li t2, (DMA_DATA & ~0xffffffff) | (31 << 4)
  tb_expect_reg t1, t2, 12
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
