# classes: int,mem,idx,stride
# random subordinate traffic (INCR, WRAP, FIXED and narrow bursts, reads and writes) confined to the
# eight words from 0x12080, at a high rate, while chained vector stores, loads, ordered and unordered
# scatters and strided stores write the words on both sides of it, the edge words included. The
# traffic's words are compared with what it wrote and the vector words with the model
#include "tb.inc"

  .equ BELOW, TCM + 0x12000
  .equ ABOVE, TCM + 0x12100

  tb_start
  li s0, BELOW
  li s1, ABOVE
  la s2, offsets64
  la s3, offsets8
  vsetivli x0, 8, e64, m1, ta, ma
  vle64.v v16, (s2)
  vsetivli x0, 16, e8, m1, ta, ma
  vle8.v v17, (s3)
  li t0, 64
  vsetvli x0, t0, e8, m1, ta, ma
  vid.v v8
  li s4, 64
  addi s5, s0, 0x40
  li s6, 0x100
  addi s7, s0, 0x7e

loop:
  # unit stride up to the lower edge word and from the upper one
  li t0, 64
  vsetvli x0, t0, e8, m1, ta, ma
  vse8.v v8, (s5)
  vsetivli x0, 8, e64, m1, ta, ma
  vse64.v v8, (s1)

  # chained: read back, change, scatter over both sides
  vle64.v v9, (s5)
  vadd.vi v9, v9, 3
  vsuxei64.v v9, (s0), v16
  vsetivli x0, 16, e8, m1, ta, ma
  vadd.vi v10, v8, 5
  vsoxei8.v v10, (s0), v17
  vsuxei8.v v10, (s1), v17

  # strided halfwords on the edge bytes of both sides
  vsetivli x0, 2, e16, m1, ta, ma
  vsse16.v v9, (s7), s6
  li t0, 64
  vsetvli x0, t0, e8, m1, ta, ma
  vadd.vi v8, v8, 7
  addi s4, s4, -1
  bnez s4, loop

  fence
  vsetivli x0, 8, e64, m1, ta, ma
  vle64.v v11, (s0)
  vle64.v v12, (s1)
  tb_finish
  tb_handler
  .section .data
  .align 3
resume_table: .dword 0
offsets64: .dword 0x78, 0x100, 0x00, 0x108, 0x70, 0x178, 0x38, 0x140
offsets8: .byte 0x7f, 0x00, 0x7e, 0x01, 0x79, 0x07, 0x78, 0x08, 0x40, 0x47, 0x3f, 0x38, 0x71, 0x0f, 0x77, 0x76
  .section .tbcfg
  .ascii "scratch 0x10012080 0x80\n"
  .ascii "traffic_rate 0.5\n"
  .ascii "check 0x10012000 0x80\n"
  .ascii "check 0x10012100 0x80\n"
