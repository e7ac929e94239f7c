# classes: int,mem,idx
# ordered scatters among back-to-back stores: an ordered scatter behind a unit-stride store writes
# after every word of it and in element order, with indices that repeat one address; a unit-stride
# store behind an ordered scatter waits for it; the same with the scatter first
#include "tb.inc"
  tb_start
  li s0, TCM
  li a1, 64
  vsetvli x0, a1, e8, m1, ta, mu
  vle8.v v8, (s0)
  vid.v v12
  vand.vi v12, v12, 15
  vsll.vi v12, v12, 3
  li t0, 56
  vmv.s.x v13, t0
  vslideup.vi v12, v13, 5
  vsetvli x0, a1, e64, m8, ta, mu
  vle64.v v16, (s0)
  li s1, TCM + 0x4000
  li s2, TCM + 0x4001
  li s5, 3
loop:
  vsetvli x0, a1, e64, m8, ta, mu
  vse64.v v16, (s1)
  vsetvli x0, a1, e8, m1, ta, mu
  vsoxei8.v v8, (s2), v12
  li a2, 45
  vsetvli x0, a2, e8, m1, ta, mu
  vse8.v v8, (s2)
  vsetvli x0, a1, e8, m1, ta, mu
  vsoxei8.v v8, (s1), v12
  vsetvli x0, a1, e64, m8, ta, mu
  addi s3, s1, 0x200
  vse64.v v16, (s3)
  vsetvli x0, a1, e8, m1, ta, mu
  vadd.vi v8, v8, 1
  addi s1, s1, 0x400
  addi s2, s2, 0x400
  addi s5, s5, -1
  bnez s5, loop
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tcm, "aw"
  .set n, 1
  .rept 64
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 15)
  .set n, n + 1
  .endr
