# classes: int,mem,mul,mask
# widening and narrowing arithmetic, extensions and widening multiply-adds at LMUL 1/2 to 4,
# masked and unmasked, with the legal overlap of a source in the top half of the destination
#include "tb.inc"

.macro widen w, lm
  vsetvli s8, x0, e\w, \lm, tu, mu
  vle\w\().v v4, (s0)
  addi s9, s0, 512
  vle\w\().v v8, (s9)
  vmslt.vv v0, v4, v8
  vwaddu.vv v16, v4, v8
  vwadd.vx v24, v4, s9, v0.t
  vwsubu.vx v16, v8, s8, v0.t
  vwsub.vv v24, v8, v4
  vwadd.wv v16, v16, v4
  vwsubu.wx v24, v24, s9, v0.t
  vwmul.vv v16, v4, v8, v0.t
  vwmulu.vx v24, v4, s9
  vwmulsu.vv v16, v8, v4
  vwmaccu.vv v24, v4, v8
  vwmacc.vx v16, s9, v8, v0.t
  vwmaccsu.vv v24, v4, v8
  vwmaccus.vx v16, s8, v4
  vs8r.v v16, (s1)
  addi s1, s1, 512
  vs8r.v v24, (s1)
  addi s1, s1, 512

  # narrowing back from the wide groups
  vnsrl.wv v12, v16, v4
  vse\w\().v v12, (s1)
  vnsra.wi v12, v24, 7, v0.t
  addi s9, s1, 256
  vse\w\().v v12, (s9)
  vnsrl.wx v12, v16, s8
  addi s9, s1, 512
  vse\w\().v v12, (s9)
  vnsra.wv v12, v24, v8
  addi s9, s1, 768
  vse\w\().v v12, (s9)
  addi s1, s1, 1024
.endm

.macro extend w, lm
  vsetvli s8, x0, e\w, \lm, tu, mu
  vle\w\().v v8, (s0)
  vmsne.vi v0, v8, 0
  vzext.vf2 v16, v4
  vsext.vf2 v20, v6, v0.t
  vs8r.v v16, (s1)
  addi s1, s1, 512
.endm

  tb_start
  li s0, TCM
  li s1, TCM + 0x8000
  li s10, 1
  vsetvli s8, x0, e8, m8, tu, mu
  vle8.v v4, (s0)

  widen 8, mf2
  widen 16, m1
  widen 32, m1
  widen 8, m2
  widen 16, m2
  widen 32, m4

  extend 16, m1
  extend 32, m2
  extend 64, m4

  # vf4 and vf8 from the bottom of a group
  vsetvli s8, x0, e64, m8, tu, mu
  vzext.vf8 v16, v4
  vsext.vf4 v24, v6
  vs8r.v v16, (s1)
  addi s1, s1, 512
  vsetvli s8, x0, e32, m4, tu, mu
  vsext.vf4 v8, v4
  vzext.vf2 v12, v14

  # a source in the top half of the destination
  vsetvli s8, x0, e16, m2, tu, mu
  vle16.v v6, (s0)
  vwaddu.vv v4, v6, v2
  vsetvli s8, x0, e32, m2, tu, mu
  vzext.vf2 v20, v21
  vsetvli s8, x0, e16, m2, tu, mu
  vnsrl.wi v16, v16, 3

  # a vl that ends inside an eg
  li s8, 11
  vsetvli x0, s8, e16, m2, tu, mu
  vwmul.vv v24, v16, v6
  vnsra.wi v28, v24, 9
  vsetvli x0, s8, e32, m1, tu, mu
  vsext.vf4 v30, v16

  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tcm, "aw"
  .set n, 1
  .rept 512
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 7)
  .set n, n + 1
  .endr
