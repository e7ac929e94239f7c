# classes: int,mem,fp,perm,illegal,vtype
# reserved encodings, illegal overlaps, an invalid frm and vill for the permutation instructions
#include "tb.inc"

  tb_start
  la t0, vdata
  vsetvli t1, x0, e8, m8, ta, ma
  vle8.v v0, (t0)
  vle8.v v8, (t0)
  vle8.v v16, (t0)
  li a0, 5
  fmv.d.x fa0, x0

  # reserved encodings
  vsetvli t1, x0, e32, m1, ta, ma
  .word 0x40802557
  .word 0x40056457
  .word 0x5d00a457
  .word 0x5218a457
  .word 0x3f0c0457
  .word 0x3b0c2457
  .word 0x030560d7
  .word 0x0f0550d7
  .word 0xc70540d7
  .word 0x5210e2d7
  .word 0x521222d7
  .word 0x42809657
  .word 0x42155457
  .word 0x4280a557
  .word 0x42892557
  .word 0x50182057
  .word 0x5008a057
  .word 0x3080b057
  .word 0x3c855057

  # group rules: index EMUL 16, a misaligned group, a partial overlap at LMUL 2
  vsetvli t1, x0, e8, m8, ta, ma
  vrgatherei16.vv v8, v16, v24
  vsetvli t1, x0, e16, m2, ta, ma
  vslideup.vi v3, v8, 1
  vslideup.vi v8, v9, 1
  vrgather.vv v8, v10, v9
  vcompress.vm v8, v10, v9
  viota.m v8, v9
  vmsif.m v4, v4
  vsetvli t1, x0, e64, m8, ta, ma
  vwredsum.vs v1, v8, v2
  vfwredosum.vs v1, v8, v2

  # frm 5 and 7 make every FP instruction illegal, the moves included
  vsetvli t1, x0, e64, m1, ta, ma
  fsrmi 5
  vfmv.f.s fa1, v8
  vfmv.s.f v8, fa0
  vfredmin.vs v1, v8, v2
  vfslide1up.vf v9, v8, fa0
  fsrmi 7
  vfredusum.vs v1, v8, v2
  vfmv.f.s fa1, v8
  fsrmi 0
  vfmv.f.s fa1, v8

  # vill set
  li t1, 1
  slli t1, t1, 63
  vsetvl t2, a0, t1
  vcpop.m a1, v1
  vfirst.m a1, v1
  vmv.x.s a1, v1
  vmv.s.x v1, a0
  vfmv.f.s fa1, v1
  vslideup.vx v2, v1, a0
  vredsum.vs v1, v2, v3
  vid.v v4
  vcompress.vm v4, v2, v1
  vsetivli x0, 4, e32, m1, ta, ma
  vmv.x.s a2, v8
  tb_pass
  tb_handler

  .section .data
resume_table: .dword 0

  .section .tcm, "aw"
  .align 6
vdata:
  .set rnd, 0x61c88647
  .rept 128
  .set rnd, (rnd ^ (rnd << 13)) & 0xffffffff
  .set rnd, rnd ^ (rnd >> 17)
  .set rnd, (rnd ^ (rnd << 5)) & 0xffffffff
  .word rnd
  .endr
