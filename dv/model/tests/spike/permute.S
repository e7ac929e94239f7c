#include "prologue.h"
  ALY_START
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

  vslideup.vi v8, v16, 0
  vslideup.vi v24, v8, 5, v0.t
  vslideup.vx v8, v16, s4
  vslideup.vx v24, v16, s2, v0.t
  vslideup.vx v8, v24, s5
  vslideup.vx v24, v8, a7
  vslidedown.vi v24, v8, 31
  vslidedown.vx v8, v16, s4, v0.t
  vslidedown.vx v24, v8, s5
  vslidedown.vx v8, v24, a7, v0.t
  vslidedown.vi v16, v16, 1
  vslidedown.vx v16, v16, s4, v0.t
  vslide1up.vx v8, v24, a6
  vslide1up.vx v24, v16, a6, v0.t
  vslide1down.vx v8, v8, a6
  vslide1down.vx v24, v16, a7, v0.t
  vfslide1up.vf v8, v16, fa0
  vfslide1up.vf v24, v8, fa1, v0.t
  vfslide1down.vf v16, v16, fa1
  vfslide1down.vf v8, v24, fa0, v0.t

  # a slide up over its own source is illegal
  vslideup.vi v16, v16, 1
  vslide1up.vx v8, v8, a6

  vrgather.vv v8, v16, v24
  vand.vx v8, v24, s4
  vrgather.vv v24, v16, v8, v0.t
  vid.v v8
  vrsub.vx v8, v8, s4
  vrgather.vv v24, v16, v8
  vadd.vx v8, v8, s2
  vrgather.vv v24, v16, v8, v0.t
  vrgather.vx v8, v16, s4
  vrgather.vx v8, v24, s2, v0.t
  vrgather.vx v8, v16, a7
  vrgather.vx v24, v16, x0, v0.t
  vrgather.vi v8, v24, 0
  vrgather.vi v8, v16, 31, v0.t
  la t2, index16
  vle16.v v24, (t2)
  vrgatherei16.vv v8, v16, v24
  vrgatherei16.vv v8, v16, v24, v0.t

  # destination over a source
  vrgather.vv v8, v8, v24
  vrgather.vv v24, v16, v24
  vrgatherei16.vv v24, v8, v24
  vrgather.vi v16, v16, 1

  vmclr.m v4
  vcompress.vm v8, v16, v4
  vmset.m v4
  vcompress.vm v24, v16, v4
  vcompress.vm v8, v24, v0
  vmsltu.vx v4, v16, s2
  vcompress.vm v24, v8, v4

  # destination over a source or the mask
  vcompress.vm v16, v16, v0
  vcompress.vm v8, v24, v8

  vredsum.vs v1, v16, v2
  vredand.vs v2, v8, v1, v0.t
  vredor.vs v3, v24, v3
  vredxor.vs v4, v16, v1, v0.t
  vredminu.vs v5, v8, v2
  vredmin.vs v6, v16, v5, v0.t
  vredmaxu.vs v7, v24, v6
  vredmax.vs v1, v8, v7, v0.t
  vwredsumu.vs v2, v16, v1
  vwredsum.vs v3, v24, v2, v0.t
  vredmaxu.vs v0, v8, v3, v0.t
  vredsum.vs v16, v16, v16
  vadd.vv v8, v8, v24

  # misaligned source group, and the widening forms at SEW 64 are illegal
  vredsum.vs v1, v17, v2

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

  li t2, 0
1:
  fsrm t2
  vfredusum.vs v1, v16, v2
  vfredosum.vs v2, v8, v1, v0.t
  vfredmin.vs v3, v24, v3
  vfredmax.vs v4, v16, v1, v0.t
  vfwredusum.vs v5, v8, v2
  vfwredosum.vs v6, v24, v5, v0.t
  vfredosum.vs v7, v16, v6
  vfredusum.vs v1, v24, v7, v0.t
  fsflags x0
  addi t2, t2, 1
  li a5, 5
  blt t2, a5, 1b
  fsrmi 0
  j next

done:
  ALY_END

  .data
  .align 6
vdata:
  .set rnd, 0x2545f491
  .rept 2048
  .set rnd, (rnd ^ (rnd << 13)) & 0xffffffff
  .set rnd, rnd ^ (rnd >> 17)
  .set rnd, (rnd ^ (rnd << 5)) & 0xffffffff
  .word rnd
  .endr
  .align 4
index16:
  .set k, 0
  .rept 512
  .hword (k * 7) % 600
  .set k, k + 1
  .endr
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
