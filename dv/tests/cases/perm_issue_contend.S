# classes: int,mem,fp,perm
# permutations of every kind among loads, stores, FMAs and mask writes that hold them back, so
# that a permutation's ops meet other issue, hazards and a busy FP sum at every step
#include "tb.inc"

  tb_start
  la s0, vdata
  la s2, out
  li s1, 12
  vsetvli t0, x0, e64, m2, ta, ma
  vle64.v v8, (s0)
  addi t0, s0, 128
  vle64.v v10, (t0)
  vid.v v20
  vmv.v.i v2, 0
  vmv.v.i v5, 0

1:
  vsetvli t0, x0, e64, m2, ta, ma
  vfredosum.vs v1, v8, v2
  addi t1, s0, 256
  vle64.v v12, (t1)
  vrgather.vv v14, v8, v20
  vfmacc.vv v16, v8, v10
  vfredusum.vs v3, v12, v1
  vmslt.vx v0, v20, s1
  vslidedown.vx v18, v14, s1, v0.t
  vle64.v v22, (s0), v0.t
  vfredosum.vs v4, v16, v3, v0.t
  vcompress.vm v24, v12, v0
  vse64.v v24, (s2)
  vslideup.vx v26, v22, s1
  vredsum.vs v5, v20, v5
  vrgather.vx v28, v16, s1
  vfadd.vv v8, v8, v18
  vsetvli t0, x0, e32, m2, ta, ma
  vfwredosum.vs v6, v10, v4
  vslide1down.vx v30, v12, s1
  vmsbf.m v7, v0
  vse32.v v30, (s2), v0.t
  vsetvli t0, x0, e64, m1, ta, ma
  vfredusum.vs v2, v26, v2
  addi s1, s1, -1
  bnez s1, 1b

  vsetvli t0, x0, e64, m2, ta, ma
  vle64.v v12, (s2)
  tb_pass
  tb_handler

  .section .data
resume_table: .dword 0

  .section .tcm, "aw"
  .align 6
out:
  .zero 256
vdata:
  .set rnd, 0x3c6ef372
  .rept 192
  .set rnd, (rnd ^ (rnd << 13)) & 0xffffffff
  .set rnd, rnd ^ (rnd >> 17)
  .set rnd, (rnd ^ (rnd << 5)) & 0xffffffff
  .word rnd & 0xbfffffff
  .endr
