# classes: int,mem,mul,mask
# a mask producer, a long masked consumer of v0 and the next producer of v0 back to back, at
# LMUL 4 and 8, with slow consumers and carry-in readers of v0
#include "tb.inc"
  tb_start
  li s0, TCM
  li s1, TCM + 0x8000
  li s10, 0x40

  .irp lm, m4, m8
  vsetvli s8, x0, e16, \lm, tu, mu
  vle16.v v8, (s0)
  addi s9, s0, 1024
  vle16.v v16, (s9)
  vmv.v.i v24, 0
  vmslt.vv v0, v8, v16
  vadd.vv v24, v8, v16, v0.t
  vmsgt.vx v0, v8, s10
  vsub.vv v24, v24, v16, v0.t
  vmseq.vi v0, v16, 0
  vs8r.v v24, (s1)
  addi s1, s1, 512

  # a divide as the masked consumer
  vmsltu.vv v0, v16, v8
  vdivu.vv v24, v8, v16, v0.t
  vmsgtu.vx v0, v16, s10
  vmul.vv v24, v24, v8, v0.t
  vmsle.vv v0, v24, v8
  vs8r.v v24, (s1)
  addi s1, s1, 512

  # carry in and merge read v0 as a whole group
  vmadc.vv v0, v8, v16
  vadc.vvm v24, v8, v16, v0
  vmsbc.vv v0, v8, v16
  vmerge.vvm v24, v24, v8, v0
  vmnot.m v0, v0
  vsbc.vvm v24, v24, v16, v0
  vmand.mm v0, v0, v1
  vs8r.v v24, (s1)
  addi s1, s1, 512
  .endr

  # the mask produced from the consumer's own result
  vsetvli s8, x0, e32, m4, tu, mu
  vle32.v v8, (s0)
  vmsgt.vi v0, v8, 0
  vadd.vi v8, v8, -5, v0.t
  vmsgt.vi v0, v8, 0
  vadd.vi v8, v8, -5, v0.t
  vmsgt.vi v0, v8, 0
  vadd.vi v8, v8, -5, v0.t
  vs4r.v v8, (s1)
  addi s1, s1, 256

  # a mask produced at one sew and consumed at another
  vsetvli s8, x0, e8, m1, tu, mu
  vle8.v v0, (s0)
  vsetvli s8, x0, e64, m8, tu, mu
  vle64.v v16, (s0)
  vadd.vi v16, v16, 1, v0.t
  vsetvli s8, x0, e8, m1, tu, mu
  vmseq.vi v0, v1, 0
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
