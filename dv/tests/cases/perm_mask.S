# classes: int,mem,mask,perm,illegal
# vcpop, vfirst, vmsbf, vmsif, vmsof, viota and vid at every SEW and LMUL, masked and unmasked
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

  vcpop.m a0, v1
  vcpop.m a1, v2, v0.t
  vfirst.m a2, v3
  vfirst.m a3, v4, v0.t
  vmsbf.m v5, v1
  vmsif.m v6, v2, v0.t
  vmsof.m v7, v3
  vmsbf.m v5, v4, v0.t
  vmsif.m v6, v5
  vmsof.m v7, v6, v0.t
  vmclr.m v4
  vfirst.m a4, v4
  vmsbf.m v5, v4
  vmsof.m v6, v4
  viota.m v8, v1
  viota.m v24, v5, v0.t
  vid.v v16
  vid.v v8, v0.t
  vmseq.vi v3, v16, 3
  vfirst.m a5, v3
  vmsif.m v7, v3

  # a mask destination over its source, and viota over its source
  vmsbf.m v5, v5
  viota.m v8, v8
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
  .set rnd, 0x3c6ef372
  .rept 2048
  .set rnd, (rnd ^ (rnd << 13)) & 0xffffffff
  .set rnd, rnd ^ (rnd >> 17)
  .set rnd, (rnd ^ (rnd << 5)) & 0xffffffff
  .word rnd
  .endr
