# classes: int,mem,mul
# dependent chains through the ALU, multiplier and divider at LMUL 1 to 8, then groups of
# different LMUL that meet on one register while a divide is still writing it
#include "tb.inc"
  tb_start
  li s0, TCM
  li s1, TCM + 0x8000

  # one chain per lmul, every step reads the step before
  .irp lm, m1, m2, m4, m8
  vsetvli s8, x0, e32, \lm, tu, mu
  vle32.v v8, (s0)
  addi s9, s0, 512
  vle32.v v16, (s9)
  vmul.vv v24, v8, v16
  vadd.vv v24, v24, v8
  vdivu.vv v0, v24, v16
  vsll.vi v0, v0, 3
  vmacc.vv v0, v24, v8
  vrem.vv v24, v0, v8
  vsub.vx v24, v24, s8
  vs8r.v v24, (s1)
  vs8r.v v0, (s1)
  addi s1, s1, 512
  .endr

  # the same at every sew with the divider's longest latency in front
  .irp w, 8, 16, 64
  vsetvli s8, x0, e\w, m2, tu, mu
  vle\w\().v v2, (s0)
  vdiv.vv v4, v2, v8
  vmulh.vv v6, v4, v2
  vadd.vv v10, v6, v4
  vremu.vv v12, v10, v2
  vmadd.vv v12, v10, v6
  vse64.v v12, (s1)
  addi s1, s1, 256
  .endr

  # divide by zero and signed overflow
  vsetivli x0, 8, e64, m1, tu, mu
  vmv.v.i v1, 0
  vmv.v.i v2, -1
  li s8, 1
  slli s8, s8, 63
  vmv.v.x v3, s8
  vdiv.vv v20, v3, v2
  vrem.vv v21, v3, v2
  vdivu.vv v22, v3, v1
  vrem.vv v23, v3, v1
  vadd.vv v20, v20, v21
  vadd.vv v22, v22, v23

  # lmul 1 divide into v8, add into v9, then an lmul 2 reader of v8-v9
  vsetivli x0, 16, e32, m1, tu, mu
  vle32.v v1, (s0)
  addi s9, s0, 64
  vle32.v v2, (s9)
  vdiv.vv v8, v1, v2
  vadd.vv v9, v1, v2
  li s10, 32
  vsetvli x0, s10, e32, m2, tu, mu
  vadd.vv v16, v8, v2
  vse32.v v16, (s1)
  addi s1, s1, 128

  # the same with the divide on v9 and the adder on v8
  vsetivli x0, 16, e64, m1, tu, mu
  vdivu.vv v9, v1, v2
  vadd.vv v8, v1, v2
  vsetivli x0, 16, e64, m2, tu, mu
  vxor.vv v18, v8, v4
  vse64.v v18, (s1)
  addi s1, s1, 128

  # a vl = 1 add into the first eg of a divide's group
  vsetvli s8, x0, e64, m8, tu, mu
  vle64.v v16, (s0)
  vdiv.vv v8, v16, v16
  vsetivli x0, 1, e64, m8, tu, mu
  vadd.vi v8, v16, 5
  vsetvli s8, x0, e64, m8, tu, mu
  vadd.vv v24, v8, v16
  vs8r.v v24, (s1)
  addi s1, s1, 512

  # write after write across lmul: the divide must not land after the younger add
  vsetivli x0, 8, e64, m1, tu, mu
  vdiv.vv v10, v1, v2
  vsetivli x0, 16, e64, m2, tu, mu
  vadd.vv v10, v4, v4
  vs2r.v v10, (s1)
  addi s1, s1, 128

  # write after read: a slow reader of v12 and a fast writer of v12
  vsetivli x0, 8, e64, m1, tu, mu
  vmv.v.i v12, 3
  vdiv.vv v13, v1, v12
  vadd.vi v12, v1, 1
  vmul.vv v14, v13, v12
  vs4r.v v12, (s1)
  addi s1, s1, 256

  # multiply-add chains with vd as a source at lmul 4
  vsetvli s8, x0, e16, m4, tu, mu
  vle16.v v4, (s0)
  addi s9, s0, 256
  vle16.v v8, (s9)
  vmv.v.v v12, v4
  vmacc.vv v12, v4, v8
  vnmsac.vx v12, s8, v8
  vmadd.vv v12, v8, v4
  vnmsub.vv v12, v4, v8
  vmulhsu.vv v16, v12, v8
  vmulhu.vx v20, v16, s9
  vse16.v v20, (s1)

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
