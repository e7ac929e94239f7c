# classes: int,mem,stride,idx,mask,mul
# back-to-back stores with nothing between them that meet on the same words: different widths and
# offsets over one region, narrow stores to one byte, partial words around full words, complementary
# and overlapping masks, strided and indexed stores over unit-stride ones, and a store whose data comes
# from a slow divide between two others, and stores resumed from vstart with another store right
# behind. Memory must end with the younger store's bytes on every word
#include "tb.inc"
  tb_start
  li s0, TCM
  li s1, TCM + 0x8000
  li a1, 64
  vsetvli x0, a1, e64, m8, ta, mu
  vle64.v v8, (s0)
  addi s9, s0, 512
  vle64.v v16, (s9)
  vxor.vv v24, v8, v16
  vsetivli x0, 8, e64, m1, ta, mu
  vadd.vi v1, v9, 1
  vadd.vi v2, v10, 2
  vadd.vi v3, v11, 3
  vadd.vi v4, v12, 4
  vadd.vi v5, v13, 5
  vadd.vi v6, v14, 6
  vadd.vi v7, v15, 7
  li t0, 0x5a3c96e10ff0a55a
  vmv.v.x v0, t0

  # widths and offsets over one region
  li a1, 64
  vsetvli x0, a1, e64, m8, ta, mu
  vse64.v v8, (s1)
  li a2, 200
  vsetvli x0, a2, e8, m8, ta, mu
  addi s9, s1, 3
  vse8.v v16, (s9)
  li a2, 100
  vsetvli x0, a2, e16, m4, ta, mu
  addi s9, s1, 6
  vse16.v v24, (s9)
  li a2, 30
  vsetvli x0, a2, e32, m2, ta, mu
  addi s9, s1, 100
  vse32.v v8, (s9)
  vsetivli x0, 16, e8, m1, ta, mu
  addi s9, s1, 5
  vse8.v v1, (s9), v0.t
  addi s9, s1, 6
  vse8.v v2, (s9), v0.t
  vsetvli x0, a1, e64, m8, ta, mu
  addi s9, s1, 512
  vse64.v v16, (s9)
  addi s9, s1, 256
  vse64.v v24, (s9)

  # the same byte, one store after another at one vtype
  li s2, TCM + 0x8800
  vsetivli x0, 1, e8, m1, ta, mu
  addi s9, s2, 3
  vse8.v v1, (s9)
  vse8.v v2, (s9)
  addi s10, s2, 4
  vse8.v v3, (s10)
  vse8.v v4, (s9)
  vse8.v v5, (s10)
  vse8.v v6, (s2)
  vse8.v v7, (s9)
  vsetivli x0, 3, e16, m1, ta, mu
  addi s9, s2, 10
  vse16.v v1, (s9)
  vse16.v v2, (s9)
  addi s9, s9, 2
  vse16.v v3, (s9)

  # partial, full, partial and full words on the same words
  li s3, TCM + 0x8900
  vsetivli x0, 4, e8, m1, ta, mu
  vse8.v v1, (s3)
  vsetivli x0, 1, e64, m1, ta, mu
  vse64.v v2, (s3)
  vsetivli x0, 2, e8, m1, ta, mu
  addi s9, s3, 1
  vse8.v v3, (s9)
  vsetivli x0, 4, e64, m1, ta, mu
  vse64.v v4, (s3)
  vsetivli x0, 1, e32, m1, ta, mu
  addi s9, s3, 4
  vse32.v v5, (s9)
  vsetivli x0, 12, e16, m1, ta, mu
  addi s9, s3, 2
  vse16.v v6, (s9)
  vsetivli x0, 4, e64, m1, ta, mu
  addi s9, s3, 8
  vse64.v v7, (s9)

  # masks: complementary bytes of the same words, then masks that overlap in part, at every width
  li s4, TCM + 0x8a00
  li a2, 64
  vsetvli x0, a2, e8, m1, ta, mu
  vse8.v v1, (s4), v0.t
  vmnot.m v0, v0
  vse8.v v2, (s4), v0.t
  vmnot.m v0, v0
  li a2, 32
  vsetvli x0, a2, e16, m1, ta, mu
  vse16.v v3, (s4), v0.t
  vsetivli x0, 16, e32, m1, ta, mu
  vse32.v v4, (s4), v0.t
  vsetivli x0, 8, e64, m1, ta, mu
  vse64.v v5, (s4), v0.t
  vsetivli x0, 16, e32, m1, ta, mu
  addi s9, s4, 4
  vse32.v v6, (s9), v0.t
  li a2, 32
  vsetvli x0, a2, e16, m1, ta, mu
  addi s9, s4, 2
  vse16.v v7, (s9), v0.t
  li a2, 64
  vsetvli x0, a2, e8, m1, ta, mu
  addi s9, s4, 1
  vse8.v v1, (s9), v0.t

  # strided and indexed stores over a unit-stride one and over each other
  li s5, TCM + 0x8c00
  li a2, 64
  vsetvli x0, a2, e8, m4, ta, mu
  vid.v v28
  li t0, 3
  vmul.vx v28, v28, t0
  li a2, 32
  vsetvli x0, a2, e16, m1, ta, mu
  vid.v v27
  vsll.vi v27, v27, 2
  vadd.vi v27, v27, 6
  li a2, 64
  vsetvli x0, a2, e64, m8, ta, mu
  vse64.v v8, (s5)
  li a2, 64
  vsetvli x0, a2, e8, m1, ta, mu
  li t1, 5
  vsse8.v v1, (s5), t1
  vsuxei8.v v2, (s5), v28
  li a2, 32
  vsetvli x0, a2, e16, m1, ta, mu
  li t1, 6
  addi s9, s5, 2
  vsse16.v v3, (s9), t1
  vsoxei16.v v4, (s5), v27
  vsuxei16.v v5, (s5), v27, v0.t
  vsetivli x0, 16, e8, m1, ta, mu
  addi s9, s5, 7
  vse8.v v6, (s9)

  # store data from a divide issued ahead of the stores, with stores on both sides of it
  li s6, TCM + 0x8e00
  vsetivli x0, 8, e32, m1, ta, mu
  vor.vi v3, v3, 1
  vdivu.vv v7, v4, v3
  vsetivli x0, 16, e8, m1, ta, mu
  vse8.v v1, (s6)
  vsetivli x0, 8, e32, m1, ta, mu
  vse32.v v7, (s6)
  vsetivli x0, 16, e8, m1, ta, mu
  addi s9, s6, 1
  vse8.v v2, (s9)
  vsetivli x0, 8, e32, m1, ta, mu
  addi s9, s6, 32
  vse32.v v7, (s9)

  # stores resumed from vstart, each with a store on its words right behind it
  li s7, TCM + 0x8f00
  vsetivli x0, 8, e8, m1, ta, mu
  vid.v v29
  vsll.vi v29, v29, 3
  li a2, 64
  vsetvli x0, a2, e8, m1, ta, mu
  li t0, 13
  csrw vstart, t0
  vse8.v v1, (s7)
  vse8.v v2, (s7), v0.t
  vsetivli x0, 16, e32, m1, ta, mu
  li t0, 9
  csrw vstart, t0
  addi s9, s7, 4
  li t1, 12
  vsse32.v v3, (s9), t1
  vse32.v v4, (s7)
  vsetivli x0, 8, e64, m1, ta, mu
  li t0, 7
  csrw vstart, t0
  vsuxei8.v v5, (s7), v29, v0.t
  li a2, 64
  vsetvli x0, a2, e8, m1, ta, mu
  vsoxei8.v v6, (s7), v28

  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tcm, "aw"
  .set n, 1
  .rept 512
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 7)
  .set n, n + 1
  .endr
