# classes: int,mem,mul,fp,perm,mask
# pairs and chains of instructions of different units writing one register group: a slow divide or
# square root followed by an add, a load and an add in either order, two loads, a permutation after an
# arithmetic write and an arithmetic write after a permutation, masked writes that keep the older
# value, and groups of different LMUL that meet on one register; each result is stored, so the last
# writer of every element is compared with the model
#include "tb.inc"
  tb_start
  li s0, TCM
  li s1, TCM + 0x6000
  li s2, 3
  fcvt.d.l f1, s2
  vsetvli t0, x0, e64, m1, ta, mu
  vle64.v v16, (s0)
  addi a7, s0, 64
  vle64.v v17, (a7)
  addi a7, s0, 128
  vle64.v v18, (a7)
  vor.vi v17, v17, 1
  vfcvt.f.xu.v v19, v18
  vmsne.vi v0, v18, 0
  li t1, 0x55
  vmv.s.x v1, t1
  vsetvli t0, x0, e8, m1, ta, mu
  vand.vv v0, v0, v1
  li s3, 4

1:
  vsetvli t0, x0, e64, m1, tu, mu

  # divider, then ALU on the same register
  vdivu.vv v8, v16, v17
  vadd.vi v8, v16, 5
  vse64.v v8, (s1)

  # load, then ALU
  addi a7, s0, 64
  vle64.v v8, (a7)
  vadd.vv v8, v8, v16
  addi a7, s1, 64
  vse64.v v8, (a7)

  # ALU, then load over it
  vsub.vv v8, v16, v18
  addi a7, s0, 128
  vle64.v v8, (a7)
  addi a7, s1, 128
  vse64.v v8, (a7)

  # two loads back to back, the second masked
  vle64.v v8, (s0)
  addi a7, s0, 192
  vle64.v v8, (a7), v0.t
  addi a7, s1, 192
  vse64.v v8, (a7)

  # square root, then a slide up that keeps element 0 of the old value
  vfsqrt.v v8, v19
  vslideup.vi v8, v16, 1
  addi a7, s1, 256
  vse64.v v8, (a7)

  # ALU, then a scalar move into element 0, then a masked multiply
  vxor.vv v8, v16, v18
  vmv.s.x v8, s3
  vmul.vv v8, v8, v17, v0.t
  addi a7, s1, 320
  vse64.v v8, (a7)

  # FMA, then a reduction into element 0, then a masked add
  vfmv.v.f v8, f1
  vfmacc.vv v8, v19, v19
  vredsum.vs v8, v16, v8
  vadd.vv v8, v8, v18, v0.t
  addi a7, s1, 384
  vse64.v v8, (a7)

  # slide down, then an FP add, then a load of part of the group
  vslidedown.vi v8, v16, 3
  vfadd.vv v8, v8, v19
  vsetivli t0, 3, e64, m1, tu, mu
  addi a7, s0, 448
  vle64.v v8, (a7)
  vsetvli t0, x0, e64, m1, tu, mu
  addi a7, s1, 448
  vse64.v v8, (a7)

  # divide at LMUL 2 into v8 and v9, an add to v9 and a load into v8 behind it
  vsetvli t0, x0, e32, m2, tu, mu
  vdiv.vv v8, v16, v18
  vsetvli t0, x0, e32, m1, tu, mu
  vadd.vi v9, v17, 7
  addi a7, s0, 512
  vle32.v v8, (a7)
  vsetvli t0, x0, e32, m2, tu, mu
  addi a7, s1, 512
  vse32.v v8, (a7)

  # compress, then a masked ALU write and a divide of the same group
  vsetvli t0, x0, e64, m1, tu, mu
  vcompress.vm v8, v18, v0
  vadd.vi v8, v16, -3, v0.t
  vremu.vv v8, v8, v17
  addi a7, s1, 640
  vse64.v v8, (a7)

  # widening multiply into v8 and v9 and a narrowing shift of them into v10, then a load into v9
  vsetvli t0, x0, e32, m1, tu, mu
  vwmulu.vv v8, v16, v17
  vnsrl.wi v10, v8, 3
  addi a7, s0, 704
  vle32.v v9, (a7)
  addi a7, s1, 768
  vse32.v v10, (a7)
  vsetvli t0, x0, e32, m2, tu, mu
  addi a7, s1, 832
  vse32.v v8, (a7)

  vsetvli t0, x0, e64, m1, ta, mu
  vadd.vi v16, v16, 1
  vadd.vv v18, v18, v17
  vfcvt.f.xu.v v19, v18
  addi s1, s1, 1024
  addi s3, s3, 9
  addi s2, s2, -1
  bnez s2, 1b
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
