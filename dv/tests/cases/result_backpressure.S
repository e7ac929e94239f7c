# classes: int,mem,mul,illegal,vtype
# many scalar results in a row behind slow divides while the core takes results at random, with
# traps waiting behind held results and a full window of independent adds behind them
#include "tb.inc"
  tb_start
  li s0, TCM
  li s1, TCM + 0x8000
  vsetvli s8, x0, e64, m8, tu, mu
  vle64.v v8, (s0)
  li s2, 24
1:
  vsetvli s8, x0, e64, m8, tu, mu
  vdiv.vv v16, v8, v8
  vsetvli a0, s2, e32, m1, tu, mu
  csrr a1, vl
  vsetivli a2, 3, e16, mf2, tu, mu
  csrr a3, vtype
  vsetvli a4, x0, e8, m2, tu, mu
  vadd.vx v2, v2, a0
  vadd.vx v4, v4, a1
  vadd.vx v6, v6, a2
  csrr a5, vstart
  .word 0x0e430157
  vadd.vx v2, v2, a3
  vadd.vx v4, v4, a4
  vadd.vx v6, v6, a5
  vadd.vi v24, v24, 1
  vadd.vi v26, v26, 1
  vadd.vi v28, v28, 1
  vadd.vi v30, v30, 1
  vadd.vi v24, v24, 2
  vadd.vi v26, v26, 2
  vadd.vi v28, v28, 2
  vadd.vi v30, v30, 2
  addi s2, s2, -1
  bnez s2, 1b
  vs8r.v v16, (s1)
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
