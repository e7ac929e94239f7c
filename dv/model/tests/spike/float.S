#include "prologue.h"
  ALY_START
  la a0, data
  li a1, 16
  vsetvli t1, a1, e32, m1, ta, mu
  vle32.v v2, (a0)
  addi a2, a0, 64
  vle32.v v3, (a2)
  addi a2, a0, 128
  vle64.v v4, (a2)
  addi a2, a0, 256
  vle64.v v6, (a2)
  flw f1, 0(a0)
  flw f2, 8(a0)
  fld f3, 128(a0)
  li t0, 0
1:
  fsrm t0
  vsetvli t1, a1, e32, m1, ta, mu
  vfadd.vv v8, v2, v3
  vfsub.vf v8, v2, f1
  vfrsub.vf v8, v2, f2
  vfmul.vv v8, v2, v3
  vfdiv.vv v8, v2, v3
  vfrdiv.vf v8, v2, f2
  vfsqrt.v v8, v2
  vfmacc.vv v8, v2, v3
  vfnmsub.vf v8, f1, v3
  vfmin.vv v9, v2, v3
  vfmax.vf v9, v2, f2
  vfsgnjn.vv v9, v2, v3
  vfsgnjx.vf v9, v2, f1
  vfclass.v v9, v2
  vmfeq.vv v10, v2, v3
  vmflt.vv v10, v2, v3
  vmfge.vf v10, v2, f2
  vmfne.vf v10, v2, f1
  vfcvt.x.f.v v9, v2
  vfcvt.rtz.xu.f.v v9, v3
  vfcvt.f.x.v v9, v2
  vfcvt.f.xu.v v9, v3
  vfrec7.v v9, v2
  vfrsqrt7.v v9, v3
  vfwadd.vv v12, v2, v3
  vfwmul.vf v12, v2, f1
  vfwmacc.vv v12, v2, v3
  vfwcvt.f.f.v v14, v2
  vfwcvt.x.f.v v14, v3
  vfwcvt.f.xu.v v14, v2
  vfncvt.f.f.w v9, v4
  vfncvt.rod.f.f.w v9, v6
  vfncvt.x.f.w v9, v4
  vfncvt.f.x.w v9, v6
  vfredosum.vs v11, v2, v3
  vfredusum.vs v11, v3, v2
  vfredmax.vs v11, v2, v3
  vfwredosum.vs v11, v2, v4
  vfmerge.vfm v9, v2, f1, v0
  vfmv.v.f v9, f2
  vfslide1down.vf v9, v2, f1
  vfmv.s.f v9, f2
  vfmv.f.s f4, v2
  vsetvli t1, a1, e64, m2, ta, mu
  vfadd.vv v8, v4, v6
  vfmul.vf v8, v4, f3
  vfdiv.vv v8, v4, v6
  vfsqrt.v v8, v6
  vfmsac.vv v8, v4, v6
  vfmin.vv v8, v4, v6
  vfcvt.xu.f.v v8, v4
  vfcvt.f.x.v v8, v6
  vfrec7.v v8, v6
  vfredosum.vs v10, v4, v6
  vmfle.vv v1, v4, v6
  vsetvli t1, a1, e16, m1, ta, mu
  vfncvt.rtz.x.f.w v9, v2
  vfwcvt.f.x.v v12, v3
  addi t0, t0, 1
  li t1, 5
  blt t0, t1, 1b
  ALY_END

  .data
  .align 6
data:
  .word 0x3f800000, 0x80000000, 0x7f800001, 0x7fc00000, 0x00000001, 0x807fffff, 0x7f7fffff, 0xff800000
  .word 0x40490fdb, 0xc2f6e979, 0x4f000000, 0xcf000001, 0x3eaaaaab, 0x00800000, 0x7f800000, 0x3f7fffff
  .word 0x00000000, 0x80000000, 0x3f800000, 0x7fc00000, 0x80000001, 0x00000002, 0x7f7fffff, 0x7f800000
  .word 0x40400000, 0x3effffff, 0x4f800000, 0x4b000001, 0xbf800000, 0x00800001, 0xff7fffff, 0x3f800001
  .dword 0x3ff0000000000000, 0x8000000000000000, 0x7ff0000000000001, 0x7ff8000000000000
  .dword 0x0000000000000001, 0x800fffffffffffff, 0x7fefffffffffffff, 0xfff0000000000000
  .dword 0x400921fb54442d18, 0xc05edd2f1a9fbe77, 0x43e0000000000000, 0xc3e0000000000001
  .dword 0x3fd5555555555555, 0x0010000000000000, 0x47efffffe0000000, 0x3810000000000000
  .dword 0x0000000000000000, 0x8000000000000000, 0x3ff0000000000001, 0x7ff8000000000000
  .dword 0x8000000000000001, 0x0000000000000002, 0x7fefffffffffffff, 0x7ff0000000000000
  .dword 0x4008000000000000, 0x36a0000000000000, 0x43f0000000000000, 0x4330000000000001
  .dword 0xbff0000000000000, 0x0010000000000001, 0xffefffffffffffff, 0x3ff0000010000001
