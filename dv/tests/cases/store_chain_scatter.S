# classes: int,mem,idx,mask
# ordered scatters right behind unit-stride stores to the same words, and the other way round: indices
# that revisit words in a scrambled order, that all hit one address, and that hit words a full-word store
# has just written, at every index and data width; an unordered scatter behind an ordered one on the same
# words, and two ordered scatters to one address back to back. Each ordered scatter lands in element order
# after every word of the store ahead of it
#include "tb.inc"
  tb_start
  li s0, TCM
  li s1, TCM + 0x9000
  li a1, 64
  vsetvli x0, a1, e64, m8, ta, mu
  vle64.v v8, (s0)
  addi s9, s0, 512
  vle64.v v16, (s9)
  vsetivli x0, 8, e64, m1, ta, mu
  vadd.vi v1, v9, 1
  vadd.vi v2, v10, 2
  vadd.vi v3, v11, 3
  li t0, 0x7e5a3c96e10ff0a5
  vmv.v.x v0, t0

  # byte indices 37 i mod 64, every element of one 64-byte block, and all at one address
  li a1, 64
  vsetvli x0, a1, e8, m1, ta, mu
  vid.v v24
  li t0, 37
  vmul.vx v24, v24, t0
  li t0, 31
  vand.vx v24, v24, t0
  vadd.vv v24, v24, v24
  vid.v v25
  vand.vi v25, v25, 1
  vadd.vi v25, v25, 5
  # 16-bit indices over words 0 to 15, descending
  li a1, 32
  vsetvli x0, a1, e16, m1, ta, mu
  vid.v v26
  li t0, 31
  vrsub.vx v26, v26, t0
  vsll.vi v26, v26, 2
  # 64-bit indices to whole words in a scrambled order
  vsetivli x0, 8, e64, m1, ta, mu
  vid.v v27
  li t0, 5
  vmul.vx v27, v27, t0
  vand.vi v27, v27, 7
  vsll.vi v27, v27, 3

  # unit-stride store, then ordered scatters over its words
  li a1, 64
  vsetvli x0, a1, e64, m8, ta, mu
  vse64.v v16, (s1)
  vsetvli x0, a1, e8, m1, ta, mu
  vsoxei8.v v1, (s1), v24
  vsoxei8.v v2, (s1), v25
  vse8.v v3, (s1), v0.t
  vsoxei8.v v2, (s1), v24, v0.t
  li a1, 32
  vsetvli x0, a1, e16, m1, ta, mu
  vsoxei16.v v3, (s1), v26
  vsuxei16.v v1, (s1), v26, v0.t
  vsetivli x0, 8, e64, m1, ta, mu
  vsoxei64.v v2, (s1), v27
  li a1, 64
  vsetvli x0, a1, e8, m1, ta, mu
  addi s9, s1, 1
  vse8.v v3, (s9)

  # the other way round: ordered scatters first, then unit-stride stores over them
  li s2, TCM + 0x9400
  vsetvli x0, a1, e8, m1, ta, mu
  vsoxei8.v v1, (s2), v25
  vsoxei8.v v2, (s2), v25
  vsoxei8.v v3, (s2), v24
  li a1, 32
  vsetvli x0, a1, e16, m1, ta, mu
  vse16.v v1, (s2), v0.t
  vsetivli x0, 8, e64, m1, ta, mu
  vsoxei64.v v3, (s2), v27
  vse64.v v1, (s2), v0.t
  vsetivli x0, 16, e32, m1, ta, mu
  addi s9, s2, 4
  vse32.v v2, (s9)

  # narrow ordered scatters into the partial words around a long store
  li s3, TCM + 0x9803
  li a1, 200
  vsetvli x0, a1, e8, m8, ta, mu
  vse8.v v8, (s3)
  li a1, 64
  vsetvli x0, a1, e8, m1, ta, mu
  li s4, TCM + 0x9800
  vsoxei8.v v1, (s4), v25
  addi s9, s4, 192
  vsoxei8.v v2, (s9), v25

  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tcm, "aw"
  .set n, 1
  .rept 128
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 11)
  .set n, n + 1
  .endr
