# classes: int,mem,mask,vstart
# unit-stride loads and stores at every EEW and LMUL, at vl = VLMAX and a vl that ends inside an
# EG, element-aligned but not word-aligned, masked, with EEW other than SEW, vl = 0 and vstart
#include "tb.inc"

.macro pair w, lm, skew
  vsetvli s8, x0, e\w, \lm, tu, mu
  addi s9, s0, \skew
  vle\w\().v v8, (s9)
  vadd.vi v8, v8, 1
  vse\w\().v v8, (s1)
  addi s1, s1, 520
  addi s8, s8, -3
  vsetvli s8, s8, e\w, \lm, tu, mu
  addi s9, s9, 8 * \skew
  vle\w\().v v16, (s9)
  vmsgtu.vx v0, v16, s9
  vse\w\().v v16, (s1), v0.t
  vle\w\().v v24, (s0), v0.t
  addi s1, s1, 520
  vse\w\().v v24, (s1)
  addi s1, s1, 520
.endm

  tb_start
  li s0, TCM
  li s1, TCM + 0x8000

  pair 8, mf8, 1
  pair 8, mf4, 3
  pair 8, mf2, 5
  pair 8, m1, 7
  pair 8, m2, 9
  pair 8, m4, 11
  pair 8, m8, 13
  pair 16, mf4, 2
  pair 16, mf2, 6
  pair 16, m1, 10
  pair 16, m2, 14
  pair 16, m4, 18
  pair 16, m8, 22
  pair 32, mf2, 4
  pair 32, m1, 12
  pair 32, m2, 20
  pair 32, m4, 28
  pair 32, m8, 36
  pair 64, m1, 8
  pair 64, m2, 24
  pair 64, m4, 40
  pair 64, m8, 56

  # eew other than sew
  li s1, TCM + 0x10000
  vsetvli s8, x0, e32, m4, tu, mu
  vle8.v v3, (s0)
  vle16.v v6, (s0)
  vle64.v v16, (s0)
  vse8.v v16, (s1)
  vse16.v v6, (s1)
  vsetvli s8, x0, e8, mf2, tu, mu
  vle64.v v24, (s0)
  vse64.v v24, (s1)

  # vl = 0 touches nothing
  vsetivli x0, 0, e32, m1, tu, mu
  vle32.v v1, (s0)
  vse32.v v1, (s1)

  # vstart inside the body, at vl and past vl
  vsetivli x0, 24, e16, m1, tu, mu
  csrwi vstart, 5
  vle16.v v2, (s0)
  csrwi vstart, 17
  vse16.v v2, (s1)
  csrr a0, vstart
  csrwi vstart, 24
  vle16.v v3, (s0)
  csrwi vstart, 30
  vse16.v v3, (s1)
  li s8, 40
  vsetvli x0, s8, e8, m1, tu, mu
  csrwi vstart, 9
  vle8.v v4, (s0), v0.t
  addi s9, s1, 256
  csrwi vstart, 31
  vse8.v v4, (s9), v0.t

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
