#include "prologue.h"
  ALY_START
  la a0, data
  addi a4, a0, 1024
  li a1, 24
  vsetvli t1, a1, e32, m2, ta, mu
  vle32.v v2, (a0)
  vle16.v v4, (a0)
  vle64.v v8, (a0)
  vse8.v v2, (a4)
  li a2, 12
  vlse32.v v6, (a0), a2
  li a2, -8
  addi a5, a4, 512
  vsse16.v v2, (a5), a2
  vsse64.v v8, (a4), zero
  vand.vi v12, v2, 7
  vsll.vi v12, v12, 2
  vluxei32.v v14, (a0), v12
  vloxei32.v v16, (a0), v12
  vsoxei32.v v2, (a4), v12
  vsuxei32.v v2, (a4), v12
  vsetvli t1, a1, e8, m1, ta, mu
  vmv.v.i v20, 0
  vsoxei8.v v2, (a4), v20
  vluxei8.v v21, (a0), v20
  vsetvli t1, a1, e64, m2, ta, mu
  vand.vi v12, v2, 7
  vsll.vi v12, v12, 3
  vsetvli t1, a1, e16, m1, ta, mu
  vluxei64.v v18, (a0), v12

  li a1, 10
  vsetvli t1, a1, e16, m1, ta, mu
  vlseg3e16.v v20, (a0)
  vsseg3e16.v v20, (a4)
  vlsseg2e8.v v24, (a0), a2
  vssseg4e16.v v20, (a4), a2
  vsetvli t1, a1, e32, m1, ta, mu
  vand.vi v12, v2, 3
  vsll.vi v12, v12, 4
  vluxseg2ei32.v v24, (a0), v12
  vsoxseg3ei32.v v20, (a4), v12
  vsetvli t1, a1, e8, mf2, ta, mu
  vlseg8e8.v v24, (a0)
  vsseg8e8.v v24, (a4)

  vl1re8.v v1, (a0)
  vl2re16.v v2, (a0)
  vl4re32.v v4, (a0)
  vl8re64.v v8, (a0)
  vs1r.v v1, (a4)
  vs2r.v v2, (a4)
  vs4r.v v4, (a4)
  vs8r.v v8, (a4)

  li a1, 45
  vsetvli t1, a1, e8, m1, ta, mu
  vlm.v v0, (a0)
  vsm.v v0, (a4)
  vle8.v v3, (a0), v0.t
  vse8.v v3, (a4), v0.t
  vsetvli t1, a1, e32, m4, ta, mu
  vle32ff.v v4, (a0), v0.t
  csrr a3, vl
  vle32.v v8, (a0), v0.t
  vsse32.v v8, (a4), a2, v0.t
  vse32.v v8, (a4)
  vle8.v v12, (a4)
  vsetvli t1, zero, e8, m1, ta, mu
  vle8ff.v v1, (a0)
  csrr a3, vl
  ALY_END

  .data
  .align 6
data:
  .rept 128
  .dword 0x0706050403020100 + 0x0808080808080808 * (. - data) / 8
  .endr
