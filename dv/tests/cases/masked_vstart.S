# classes: int,mem,mul,mask,vstart
# arithmetic, loads and stores started at a nonzero vstart, masked and unmasked, at LMUL 1 to 8,
# with vstart inside the last EG, equal to vl and above it
#include "tb.inc"

.macro group w, lm, start
  vsetvli s8, x0, e\w, \lm, tu, mu
  vle\w\().v v8, (s0)
  vmsgtu.vx v0, v8, s0
  li s9, \start
  csrw vstart, s9
  vadd.vv v16, v8, v8, v0.t
  csrw vstart, s9
  vmul.vx v16, v16, s8
  csrw vstart, s9
  vdivu.vv v24, v16, v8, v0.t
  csrw vstart, s9
  vle\w\().v v24, (s2), v0.t
  csrw vstart, s9
  vse\w\().v v16, (s1), v0.t
  csrw vstart, s9
  vse\w\().v v24, (s1)
  addi s1, s1, 520
  vs8r.v v16, (s1)
  addi s1, s1, 520
.endm

  tb_start
  li s0, TCM
  li s1, TCM + 0x8000
  li s2, TCM + 0x400

  group 8, m1, 1
  group 16, m2, 30
  group 32, m4, 63
  group 64, m8, 33
  group 8, m8, 500
  group 32, mf2, 5

  # vstart equal to vl and above it
  vsetivli x0, 10, e32, m1, tu, mu
  csrwi vstart, 10
  vadd.vi v1, v8, 1
  csrwi vstart, 12
  vle32.v v1, (s0)
  csrwi vstart, 31
  vse32.v v1, (s1)

  # vstart in the last element of the body, and widening and compare forms
  csrwi vstart, 9
  vadd.vi v2, v8, 1
  vsetivli x0, 16, e16, m1, tu, mu
  csrwi vstart, 7
  vwadd.vv v4, v8, v9
  csrwi vstart, 3
  vmseq.vv v3, v8, v9
  csrwi vstart, 11
  vnsrl.wi v6, v4, 4
  csrwi vstart, 5
  vmadc.vv v7, v8, v9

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
