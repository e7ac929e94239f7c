# classes: int,mem,stride,idx,seg,mask
# a store, a load of some of its words, and a store over the same words, at different widths and
# offsets, with the load unit-stride, strided, indexed or segment; then the copy loop pattern, load A,
# store B, load B, store C, where each load reads the bytes of the store before it. The loads must see
# the older store and never the younger one
#include "tb.inc"
  tb_start
  li s0, TCM
  li s1, TCM + 0xa000
  li a1, 64
  vsetvli x0, a1, e64, m8, ta, mu
  vle64.v v8, (s0)
  addi s9, s0, 512
  vle64.v v16, (s9)
  vsetivli x0, 8, e64, m1, ta, mu
  vadd.vi v1, v9, 1
  vadd.vi v2, v10, 2
  vadd.vi v3, v11, 3
  li t0, 0x6b5a3c96e10ff0a5
  vmv.v.x v0, t0
  li a1, 64
  vsetvli x0, a1, e8, m1, ta, mu
  vid.v v7
  li t0, 13
  vmul.vx v7, v7, t0
  li t0, 63
  vand.vx v7, v7, t0

  # unit-stride store, load, store
  vsetivli x0, 16, e32, m1, ta, mu
  vse32.v v1, (s1)
  vle32.v v4, (s1)
  addi s9, s1, 1
  li a1, 20
  vsetvli x0, a1, e8, m1, ta, mu
  vse8.v v2, (s9)
  vle8.v v5, (s1)
  vsetivli x0, 8, e64, m1, ta, mu
  vse64.v v3, (s1), v0.t
  vle64.v v6, (s1)
  vsetivli x0, 16, e32, m1, ta, mu
  addi s9, s1, 12
  vse32.v v4, (s9)

  # strided and indexed loads between stores
  li s2, TCM + 0xa200
  li a1, 64
  vsetvli x0, a1, e8, m1, ta, mu
  vse8.v v1, (s2)
  li t1, 3
  vlse8.v v20, (s2), t1
  vse8.v v2, (s2), v0.t
  vluxei8.v v21, (s2), v7
  vsoxei8.v v3, (s2), v7
  vloxei8.v v22, (s2), v7
  li a1, 32
  vsetvli x0, a1, e16, m1, ta, mu
  vse16.v v21, (s2)
  vle16.v v23, (s2)

  # segment loads between stores
  li s3, TCM + 0xa400
  li a1, 64
  vsetvli x0, a1, e8, m1, ta, mu
  vse8.v v1, (s3)
  vsetivli x0, 16, e8, m1, ta, mu
  vlseg4e8.v v24, (s3)
  addi s9, s3, 2
  vse8.v v2, (s9), v0.t
  vlseg3e8.v v28, (s3), v0.t
  vsetivli x0, 8, e16, m1, ta, mu
  vsseg2e16.v v24, (s3)
  vlseg2e16.v v24, (s3)

  # copy loop pattern over three buffers
  li s4, TCM + 0xa800
  li s5, TCM + 0xac00
  li a1, 64
  vsetvli x0, a1, e64, m8, ta, mu
  vle64.v v8, (s0)
  vse64.v v8, (s4)
  vle64.v v16, (s4)
  vadd.vi v16, v16, 1
  vse64.v v16, (s5)
  li a1, 128
  vsetvli x0, a1, e32, m8, ta, mu
  addi s9, s4, 4
  vle32.v v8, (s9)
  vse32.v v8, (s4)
  vle32.v v16, (s4)
  vse32.v v16, (s5)
  vle32.v v24, (s5)

  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tcm, "aw"
  .set n, 1
  .rept 128
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 13)
  .set n, n + 1
  .endr
