# classes: int,mem,idx,ecc
# harness: --no-traffic
# vsuxei8 with vl = 2: element 0 writes byte 0 of word C in bank 1, which holds a double-bit error, and
# element 1 byte 1 of word A in bank 0. The subordinate port writes A whole and then reads it, both started
# by the vector side's access to A. The write is kept, the read returns it without element 1's byte, and the
# resumed store writes element 1 over it
#include "tb.inc"
  .equ WORD_A, TCM + 0x8000
  .equ WORD_C, TCM + 0x8008
  .equ DMA_DATA, 0x1122334455667788
  tb_start
  li s0, WORD_A
  sd zero, 0(s0)
  sd zero, 8(s0)
  li t0, 0xa5
  vsetivli x0, 2, e8, m1, ta, mu
  vmv.v.x v8, t0
  li t0, 0x0108
  vsetivli x0, 1, e16, m1, ta, mu
  vmv.s.x v16, t0

  li s8, TB_CTRL
  li t1, WORD_C
  sd t1, 0(s8)
  li t1, DMA_DATA
  sd t1, 0x28(s8)
  li t1, WORD_A | (1 << 48)
  sd t1, 0x30(s8)
  li t1, WORD_A | (2 << 48)
  sd t1, 0x38(s8)
  vsetivli x0, 2, e8, m1, ta, mu
store:
  vsuxei8.v v8, (s0), v16
  tb_expect_fault 1, 7, 0, 10

  # both subordinate transfers ran, the read saw the subordinate write whole
  li s8, TB_CTRL
  ld t1, 0x50(s8)
  tb_expect t1, 2, 11
  ld t1, 0x40(s8)
  li t2, DMA_DATA
  tb_expect_reg t1, t2, 12

  # after the resume: the subordinate word with element 1 in byte 1, element 0 in word C
  ld t1, 0(s0)
  li t2, (DMA_DATA & ~0xff00) | 0xa500
  tb_expect_reg t1, t2, 13
  lbu t1, 8(s0)
  tb_expect t1, 0xa5, 14
  tb_pass
  tb_handler
  .section .data
resume_table: .dword store, 0
