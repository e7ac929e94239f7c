# classes: int,mem,idx,ecc
# a load whose last word holds a double-bit error is followed by narrow scatters whose consecutive elements
# merge in held words. The load's fault flushes them with nothing written, and after the resume they write
# every element once
#include "tb.inc"
  tb_start
  li s0, TCM
  li a1, 64
  vsetvli x0, a1, e64, m8, ta, mu
  vle64.v v8, (s0)
  li a2, 32
  vsetvli x0, a2, e16, m1, ta, mu
  vid.v v16
  vsrl.vi v17, v16, 2
  vsll.vi v17, v17, 6
  vand.vi v16, v16, 3
  vor.vv v16, v16, v17

  li s8, TB_CTRL
  li t1, TCM + 0x1f8
  sd t1, 0(s8)
  li s1, TCM + 0x8000
  li s2, TCM + 0x8800
  vsetvli x0, a1, e64, m8, ta, mu
load:
  vle64.v v24, (s0)
  vsetvli x0, a2, e8, mf2, ta, mu
  vsuxei16.v v8, (s1), v16
  vsoxei16.v v9, (s2), v16
  tb_expect_fault 1, 5, 63, 10
  tb_pass
  tb_handler
  .section .data
resume_table: .dword load, 0
  .section .tcm, "aw"
  .set n, 1
  .rept 64
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 13)
  .set n, n + 1
  .endr
