#include "prologue.h"
  ALY_START
  la a0, data
  li a1, 64
  vsetvli t1, a1, e8, m4, ta, mu
  vle8.v v4, (a0)
  addi a2, a0, 256
  vle8.v v8, (a2)
  vadd.vv v12, v4, v8
  vsub.vx v12, v4, a1
  vrsub.vi v16, v4, -3
  vand.vv v16, v4, v8
  vor.vi v16, v4, 5
  vxor.vx v16, v4, a0
  vminu.vv v16, v4, v8
  vmax.vx v16, v4, a1
  vsll.vi v16, v4, 3
  vsra.vv v16, v4, v8
  vsrl.vx v16, v4, a1
  vmseq.vv v1, v4, v8
  vmsltu.vx v2, v4, a1
  vmsgt.vi v3, v4, -2
  vmerge.vvm v16, v4, v8, v0
  vmv.v.x v20, a0
  vmadc.vvm v1, v4, v8, v0
  vadc.vvm v16, v4, v8, v0
  vsbc.vxm v16, v4, a1, v0
  vmsbc.vv v2, v4, v8

  li a1, 37
  vsetvli t1, a1, e16, m2, ta, mu
  csrwi vxrm, 0
  vsaddu.vv v12, v4, v8
  vsadd.vi v12, v4, -7
  vssubu.vx v12, v4, a1
  vssub.vv v12, v4, v8
  vaaddu.vv v12, v4, v8
  csrwi vxrm, 1
  vaadd.vx v12, v4, a1
  csrwi vxrm, 2
  vasubu.vv v12, v4, v8
  csrwi vxrm, 3
  vasub.vv v12, v4, v8
  vsmul.vv v12, v4, v8
  vssrl.vi v12, v4, 5
  vssra.vx v12, v4, a1
  csrwi vxrm, 0
  vnclip.wi v14, v4, 3
  vnclipu.wx v15, v8, a1
  vnsrl.wv v14, v4, v8
  csrr a3, vxsat
  csrr a3, vcsr
  csrwi vxsat, 0

  vmul.vv v12, v4, v8
  vmulh.vx v12, v4, a1
  vmulhu.vv v12, v4, v8
  vmulhsu.vv v12, v4, v8
  vdiv.vv v12, v4, v8
  vdivu.vx v12, v4, a1
  vrem.vv v12, v4, v8
  vremu.vv v12, v4, v8
  vmacc.vv v12, v4, v8
  vnmsac.vx v12, a1, v8
  vmadd.vv v12, v4, v8
  vnmsub.vv v12, v4, v8
  vwadd.vv v16, v4, v8
  vwaddu.wv v16, v16, v8
  vwsub.vx v16, v4, a1
  vwmul.vv v16, v4, v8
  vwmulsu.vv v16, v4, v8
  vwmaccu.vv v16, v4, v8
  vwmaccsu.vx v16, a1, v8
  vwmaccus.vx v16, a1, v8
  vzext.vf2 v20, v4
  vsext.vf2 v20, v8

  li a1, 200
  vsetvli t1, a1, e8, m4, ta, mu
  vmsltu.vx v0, v4, a1
  vadd.vv v12, v4, v8, v0.t
  vredsum.vs v1, v4, v8
  vredmaxu.vs v1, v4, v8, v0.t
  vredmin.vs v1, v4, v8
  vredxor.vs v1, v4, v8
  vwredsum.vs v2, v4, v8
  vwredsumu.vs v2, v4, v8, v0.t
  vmand.mm v1, v0, v2
  vmornot.mm v1, v0, v2
  vmxnor.mm v1, v0, v2
  vcpop.m a3, v0
  vfirst.m a3, v1
  vcpop.m a3, v2, v0.t
  vmsbf.m v3, v0
  vmsif.m v3, v2, v0.t
  vmsof.m v3, v1
  viota.m v12, v0
  vid.v v16, v0.t
  vcompress.vm v12, v4, v0

  li a1, 50
  vsetvli t1, a1, e32, m2, ta, mu
  vslideup.vi v12, v4, 3
  vslideup.vx v12, v4, a1
  vslidedown.vi v12, v4, 7
  li a2, 30
  vslidedown.vx v12, v4, a2
  vslide1up.vx v12, v4, a0
  vslide1down.vx v12, v4, a0
  vrgather.vv v12, v4, v8
  vrgather.vx v12, v4, a2
  vrgather.vi v12, v4, 9
  vand.vi v20, v8, 15
  vrgather.vv v12, v4, v20
  vsetvli t1, a1, e16, m1, ta, mu
  vand.vi v20, v8, 15
  vsetvli t1, a1, e32, m2, ta, mu
  vrgatherei16.vv v12, v4, v20
  vmv.x.s a3, v4
  vmv.s.x v12, a0
  vmv2r.v v14, v4
  vmv4r.v v16, v4
  vsetvli t1, a1, e64, m8, ta, mu
  vmv8r.v v16, v8
  vmv.x.s a3, v16

  vsetivli t1, 7, e16, mf2, ta, mu
  vadd.vv v1, v2, v3
  vsetivli t1, 31, e8, mf8, tu, mu
  vadd.vv v1, v2, v3
  vsetvli t1, zero, e32, mf2, ta, ma
  vsetvli zero, zero, e16, mf4, ta, ma
  vsetvli t1, zero, e64, m1, ta, ma
  vsetvli zero, zero, e8, m1, ta, ma
  li a2, 0x55
  vsetvl t1, a1, a2
  li a2, 0x200
  vsetvl t1, a1, a2
  vsetvli t1, a1, e64, mf2, ta, ma
  vmv1r.v v1, v2
  vl1re8.v v1, (a0)
  csrr a3, vtype
  csrr a3, vl
  csrr a3, vlenb
  ALY_END

  .data
  .align 6
data:
  .dword 0x0123456789abcdef, 0xfedcba9876543210, 0x8000000000000000, 0x7fffffffffffffff
  .dword 0x00000000ffffffff, 0xffffffff00000000, 0x8080808080808080, 0x7f7f7f7f7f7f7f7f
  .dword 0x0000000000000001, 0xffffffffffffffff, 0x1111111111111111, 0x9999999999999999
  .dword 0x0f0f0f0f0f0f0f0f, 0xf0f0f0f0f0f0f0f0, 0x0000800000008000, 0x7fff7fff80008000
  .rept 56
  .dword 0x13579bdf02468ace
  .endr
  .dword 0x0000000000000003, 0xfffffffffffffffd, 0x8000000000000000, 0xffffffffffffffff
  .dword 0x0000000000000000, 0x0000000100000001, 0x0808080808080808, 0x0102030405060708
  .rept 60
  .dword 0x2468ace013579bdf
  .endr
