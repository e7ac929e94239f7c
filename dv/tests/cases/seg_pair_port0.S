# classes: int,mem,seg,idx,mul,fp
# segment loads whose field pairs meet fixed-pipe writes on write port 0: an older ALU stream that
# writes port 0 in every cycle while the groups wait, interleaved dependent chains that leave it free
# in about every other cycle, an FMA stream of six-cycle latency, and younger arithmetic that issues
# once the load is checked; each load is read back at once by arithmetic on its last fields
#include "tb.inc"

  .equ BASE, TCM + 0x6000

  tb_start
  li s0, BASE
  li t0, 128
  vsetvli x0, t0, e32, m8, ta, mu
  vid.v v16
  vadd.vi v24, v16, 3
  vsetivli x0, 8, e64, m1, tu, mu
  vid.v v1
  vsll.vi v1, v1, 6

  # ALU stream on port 0 in every cycle, older than the loads
  li t0, 128
  vsetvli x0, t0, e32, m8, ta, mu
  vadd.vv v16, v24, v24
  vsub.vv v16, v24, v16
  vxor.vv v16, v16, v24
  vadd.vv v16, v16, v24
  li t0, 32
  vsetvli x0, t0, e16, m1, ta, mu
  vlseg8e16.v v8, (s0)
  vadd.vv v2, v14, v15
  vsetvli x0, t0, e16, m1, ta, mu
  vlseg7e16.v v8, (s0)
  vadd.vv v3, v13, v14

  # two dependent chains, each waiting for its own last write
  vsetivli x0, 8, e64, m1, ta, mu
  vadd.vv v16, v16, v17
  vadd.vv v18, v18, v19
  vadd.vv v16, v16, v17
  vadd.vv v18, v18, v19
  vadd.vv v16, v16, v17
  vadd.vv v18, v18, v19
  vadd.vv v16, v16, v17
  vadd.vv v18, v18, v19
  vluxseg8ei64.v v8, (s0), v1
  vadd.vv v16, v16, v17
  vadd.vv v18, v18, v19
  vadd.vv v16, v16, v17
  vadd.vv v18, v18, v19
  vadd.vv v16, v16, v17
  vadd.vv v18, v18, v19
  vadd.vv v4, v15, v14

  # FMA and multiplier streams around a two-group load of three fields at EMUL 2
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, mu
  vfmacc.vv v16, v24, v24
  vsetvli x0, t0, e32, m2, ta, mu
  vlseg3e32.v v8, (s0)
  vsetvli x0, t0, e64, m8, ta, mu
  vmul.vv v24, v24, v16
  vfmacc.vv v16, v24, v24
  vsetvli x0, t0, e32, m2, ta, mu
  vadd.vv v2, v12, v10

  # younger arithmetic that issues once the load is checked
  li t0, 16
  vsetvli x0, t0, e8, m1, ta, mu
  vlseg8e8.v v8, (s0)
  li t0, 128
  vsetvli x0, t0, e32, m8, ta, mu
  vadd.vv v16, v24, v24
  vsetvli x0, t0, e32, m8, ta, mu
  vmul.vv v24, v16, v24
  li t0, 16
  vsetvli x0, t0, e8, m1, ta, mu
  vadd.vv v0, v15, v14
  vadd.vv v1, v8, v9

  tb_pass
  tb_handler
  .data
resume_table: .dword 0
  .section .tcm, "aw"
  .space 0x6000
  .set n, 1
  .rept 1024
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 7)
  .set n, n + 1
  .endr
