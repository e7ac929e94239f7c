#include "prologue.h"
  ALY_START
  la a0, data
  addi a4, a0, 512
  li a1, 16
  vsetvli t1, a1, e32, m1, ta, mu
  addi a2, a0, 2
  vle32.v v2, (a2)
  vle32.v v2, (a0)
  addi a2, a0, 2
  vse16.v v2, (a2)
  vse32.v v2, (a2)
  li a5, 1
  slli a5, a5, 32
  vle32.v v3, (a5)
  li a2, 0x1000
  sub a6, a5, a2
  sub a6, a6, a2
  vsse32.v v2, (a6), a2
  vs1r.v v2, (a4)
  vle32ff.v v4, (a5)
  csrr a3, vl
  addi a6, a5, -8
  vle32ff.v v5, (a6)
  csrr a3, vl
  vsetvli t1, a1, e32, m1, ta, mu
  vmv.v.i v0, 0
  li t0, 0x80
  vmv.s.x v0, t0
  addi a6, a5, -28
  vle32.v v6, (a6), v0.t
  li t0, 0x7f
  vmv.s.x v0, t0
  vle32.v v6, (a6), v0.t
  addi a6, a5, -16
  vle32.v v7, (a6)
  vs1r.v v7, (a4)
  csrwi vstart, 3
  vle32.v v7, (a0)
  csrwi vstart, 20
  vle32.v v7, (a0)
  csrwi vstart, 5
  vs1r.v v7, (a4)
  csrwi vstart, 2
  vadd.vv v8, v2, v2

  li a1, 8
  vsetvli t1, a1, e32, m1, ta, mu
  addi a6, a5, -40
  vlseg3e32.v v10, (a6)
  vs4r.v v8, (a4)
  vsseg3e32.v v1, (a6)
  vlseg3e32ff.v v10, (a6)
  csrr a3, vl
  li a1, 8
  vsetvli t1, a1, e32, m1, ta, mu
  li a2, 0x80000000
  vmv.v.x v20, a2
  vmv.v.i v21, 0
  vslideup.vi v21, v20, 5
  vsoxei32.v v2, (a4), v21
  vluxseg2ei32.v v10, (a4), v21
  vs2r.v v10, (a4)
  li a1, 16
  vsetvli t1, a1, e16, m2, ta, mu
  vadd.vv v3, v4, v6
  vwadd.vv v4, v4, v8
  vwadd.vv v4, v5, v8
  vnsrl.wi v5, v4, 1
  vadd.vv v0, v2, v4, v0.t
  vmseq.vv v1, v2, v4
  vmseq.vv v2, v2, v4
  vslideup.vi v2, v2, 1
  vrgather.vv v4, v4, v6
  vcompress.vm v2, v4, v2
  vredsum.vs v2, v4, v1
  vsetvli t1, a1, e64, m8, ta, mu
  vwadd.vv v16, v8, v8
  vsetvli t1, a1, e16, m1, ta, mu
  vfadd.vv v1, v2, v3
  li t0, 5
  fsrm t0
  vsetvli t1, a1, e32, m1, ta, mu
  vfadd.vv v1, v2, v3
  fsrmi 0
  .word 0x8c000057
  .word 0x92000057
  vsetvli t1, a1, e32, m1, ta, mu
  vsetvli x0, x0, e8, m1, ta, mu
  csrr a3, vl
  vsetvli x0, x0, e8, m1, ta, mu
  csrr a3, vtype
  vl1re32.v v1, (a0)
  vs1r.v v1, (a4)
  vmv1r.v v2, v1
  csrw vl, a1
  vsetvli t1, a1, e8, m1, ta, mu
  csrwi vstart, 5
  vmv.x.s a3, v2
  ALY_END

  .data
  .align 6
data:
  .rept 128
  .dword 0x0706050403020100 + 0x0808080808080808 * (. - data) / 8
  .endr
