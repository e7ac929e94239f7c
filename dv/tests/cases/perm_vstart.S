# classes: int,mem,fp,perm,illegal,vstart
# permutation instructions started at vstart 1, vl - 1, vl and past vl; those that need vstart = 0 trap
#include "tb.inc"

  .macro resumable start
  csrw vstart, \start
  vslideup.vx v8, v16, a0
  csrw vstart, \start
  vslidedown.vi v24, v16, 3, v0.t
  csrw vstart, \start
  vslide1up.vx v8, v24, a6
  csrw vstart, \start
  vslide1down.vx v24, v8, a6, v0.t
  csrw vstart, \start
  vrgather.vv v8, v16, v24
  csrw vstart, \start
  vrgather.vi v24, v16, 2, v0.t
  csrw vstart, \start
  vrgatherei16.vv v8, v16, v24, v0.t
  csrw vstart, \start
  vid.v v8, v0.t
  csrw vstart, \start
  vmv.s.x v16, a6
  csrw vstart, \start
  vfslide1down.vf v8, v16, fa0
  csrw vstart, \start
  vfmv.s.f v24, fa1
  csrw vstart, \start
  vmv.x.s a1, v8
  csrw vstart, \start
  vfmv.f.s fa2, v8
  .endm

  .macro restart start
  csrw vstart, \start
  vredsum.vs v1, v16, v2
  csrw vstart, \start
  vwredsumu.vs v1, v16, v2
  csrw vstart, \start
  vfredosum.vs v1, v16, v2
  csrw vstart, \start
  vfredusum.vs v1, v16, v2
  csrw vstart, \start
  vcompress.vm v8, v16, v0
  csrw vstart, \start
  vcpop.m a1, v1
  csrw vstart, \start
  vfirst.m a1, v1
  csrw vstart, \start
  vmsbf.m v5, v1
  csrw vstart, \start
  vmsif.m v5, v1
  csrw vstart, \start
  vmsof.m v5, v1
  csrw vstart, \start
  viota.m v8, v1
  .endm

  tb_start
  la s1, vdata
  vsetvli t0, x0, e8, m8, ta, ma
  vle8.v v0, (s1)
  addi t0, s1, 512
  vle8.v v8, (t0)
  addi t0, s1, 1024
  vle8.v v16, (t0)
  addi t0, s1, 1536
  vle8.v v24, (t0)
  la t0, scalars
  fld fa0, 0(t0)
  flw fa1, 8(t0)
  ld a6, 16(t0)
  li a0, 2
  la s0, vtypes

next:
  ld t0, 0(s0)
  bltz t0, done
  ld t1, 8(s0)
  addi s0, s0, 16
  vsetvl s3, t1, t0
  li s6, 1
  addi s7, s3, -1
  addi s8, s3, 3
  resumable s6
  resumable s7
  resumable s3
  resumable s8
  restart s6
  restart s8
  j next

done:
  tb_pass
  tb_handler

  .section .data
resume_table: .dword 0
  .align 3
scalars:
  .dword 0x3ff8000000000000, 0xffffffffbfc00000, 0x0123456789abcdef
vtypes:
  .dword 0x00, -1, 0x09, 40, 0x13, -1, 0x1a, 13, 0x17, -1, 0x02, 200, 0x18, 1
  .dword -1

  .section .tcm, "aw"
  .align 6
vdata:
  .set rnd, 0x85ebca6b
  .rept 512
  .set rnd, (rnd ^ (rnd << 13)) & 0xffffffff
  .set rnd, rnd ^ (rnd >> 17)
  .set rnd, (rnd ^ (rnd << 5)) & 0xffffffff
  .word rnd
  .endr
