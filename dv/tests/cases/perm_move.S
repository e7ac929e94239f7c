# classes: int,mem,fp,perm,illegal
# integer and FP scalar moves at every SEW and LMUL, with vl = 0 among the vtypes
#include "tb.inc"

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
  addi s1, s1, 1024
  addi s1, s1, 1024
  la t0, scalars
  fld fa0, 0(t0)
  flw fa1, 8(t0)
  ld a6, 16(t0)
  ld a7, 24(t0)
  la s0, vtypes

  # one pass of the body per vtype: s2 VLMAX, s3 vl, s4 VLMAX - 1, s5 VLMAX + 1
next:
  ld t0, 0(s0)
  bltz t0, done
  ld t1, 8(s0)
  addi s0, s0, 16
  vsetvl s2, x0, t0
  vsetvl s3, t1, t0
  vl1re8.v v0, (s1)
  addi s1, s1, 64
  addi s4, s2, -1
  addi s5, s2, 1

  vmv.x.s a0, v16
  vmv.x.s a1, v9
  vmv.s.x v8, a6
  vmv.s.x v3, a7
  vmv.s.x v9, x0
  vfmv.f.s fa2, v16
  vfmv.f.s fa3, v9
  vfmv.s.f v8, fa0
  vfmv.s.f v24, fa1
  vmv.x.s a2, v8
  vfmv.f.s fa4, v24
  j next

done:
  tb_pass
  tb_handler

  .section .data
resume_table: .dword 0
  .align 3
scalars:
  .dword 0xc00921fb54442d18, 0xffffffff3f7fffff, 0x8765432112345678, 0x10000000000
vtypes:
  .dword 0x05, -1, 0x06, -1, 0x07, -1, 0x00, -1, 0x01, -1, 0x02, -1, 0x03, -1
  .dword 0x0e, -1, 0x0f, -1, 0x08, -1, 0x09, -1, 0x0a, -1, 0x0b, -1
  .dword 0x17, -1, 0x10, -1, 0x11, -1, 0x12, -1, 0x13, -1
  .dword 0x18, -1, 0x19, -1, 0x1a, -1, 0x1b, -1
  .dword 0xc3, 300, 0x0a, 37, 0x91, 1, 0x1b, 0, 0x18, 5, 0x05, 3, 0x17, 7
  .dword -1

  .section .tcm, "aw"
  .align 6
vdata:
  .set rnd, 0x9e3779b9
  .rept 2048
  .set rnd, (rnd ^ (rnd << 13)) & 0xffffffff
  .set rnd, rnd ^ (rnd >> 17)
  .set rnd, (rnd ^ (rnd << 5)) & 0xffffffff
  .word rnd
  .endr
