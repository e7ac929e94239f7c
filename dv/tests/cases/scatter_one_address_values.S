# classes: int,mem,idx,mask
# ordered scatters of every width with every element on one address and a distinct value in each
# element, each followed by a load of that address, so the last element must be the one that stays
#include "tb.inc"
  tb_start
  li s1, TCM + 0x8000
  li s2, TCM + 0x8040

  # sew 8, vl 64
  li a1, 64
  vsetvli x0, a1, e8, m1, ta, mu
  vid.v v8
  vadd.vi v8, v8, 1
  vmv.v.i v16, 0
  vsoxei8.v v8, (s1), v16
  vsetivli x0, 1, e64, m1, ta, mu
  vle64.v v24, (s1)

  # sew 16, vl 32, bytes of one element differ too
  li a1, 32
  li t0, 0x0301
  vsetvli x0, a1, e16, m1, ta, mu
  vid.v v8
  vmul.vx v8, v8, t0
  vadd.vx v8, v8, t0
  vmv.v.i v16, 0
  vsoxei16.v v8, (s1), v16
  vsetivli x0, 1, e64, m1, ta, mu
  vle64.v v25, (s1)

  # sew 32, vl 32, the word's upper half left from sew 16
  li t0, 0x07050301
  vsetvli x0, a1, e32, m2, ta, mu
  vid.v v8
  vmul.vx v8, v8, t0
  vadd.vx v8, v8, t0
  vmv.v.i v16, 0
  vsoxei32.v v8, (s1), v16
  vsetivli x0, 1, e64, m1, ta, mu
  vle64.v v26, (s1)

  # sew 64, vl 32, full words
  li t0, 0x0f0d0b0907050301
  vsetvli x0, a1, e64, m4, ta, mu
  vid.v v8
  vmul.vx v8, v8, t0
  vadd.vx v8, v8, t0
  vmv.v.i v16, 0
  vsoxei64.v v8, (s1), v16
  vsetivli x0, 1, e64, m1, ta, mu
  vle64.v v27, (s1)

  # sew 8 on the upper half of a second word, narrow index, every element one byte apart from the last
  li a1, 64
  vsetvli x0, a1, e8, m1, ta, mu
  vid.v v8
  vrsub.vx v8, v8, a1
  vmv.v.i v16, 4
  vsoxei8.v v8, (s2), v16
  vsetivli x0, 1, e64, m1, ta, mu
  vle64.v v28, (s2)

  # the loaded words, through a store of their own
  li s3, TCM + 0x8080
  vsetivli x0, 1, e64, m1, ta, mu
  vse64.v v24, (s3)
  addi s3, s3, 8
  vse64.v v25, (s3)
  addi s3, s3, 8
  vse64.v v26, (s3)
  addi s3, s3, 8
  vse64.v v27, (s3)
  addi s3, s3, 8
  vse64.v v28, (s3)

  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
