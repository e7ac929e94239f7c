# classes: int,mem,fp,perm,illegal
# FP reductions over random operands under every rounding mode, masked and unmasked, with fflags read back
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

  li s6, 0
1:
  fsrm s6
  vfredusum.vs v1, v16, v2
  vfredosum.vs v2, v8, v1, v0.t
  vfredmin.vs v3, v24, v3
  vfredmax.vs v4, v16, v1, v0.t
  vfwredusum.vs v5, v8, v2, v0.t
  vfwredosum.vs v6, v24, v5
  frflags a0
  fsflags x0
  addi s6, s6, 1
  li s7, 5
  blt s6, s7, 1b
  fsrmi 0
  vfadd.vv v8, v8, v24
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
  .dword 0x17, -1, 0x10, -1, 0x11, -1, 0x12, -1, 0x13, -1
  .dword 0x18, -1, 0x19, -1, 0x1a, -1, 0x1b, -1
  .dword 0x93, 100, 0x1b, 0, 0x18, 5, 0x17, 7, 0x08, 8
  .dword -1

  .section .tcm, "aw"
  .align 6
vdata:
  .set rnd, 0x68e31da4
  .rept 2048
  .set rnd, (rnd ^ (rnd << 13)) & 0xffffffff
  .set rnd, rnd ^ (rnd >> 17)
  .set rnd, (rnd ^ (rnd << 5)) & 0xffffffff
  .word rnd
  .endr
