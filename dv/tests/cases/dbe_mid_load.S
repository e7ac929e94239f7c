# classes: int,mem,mul,ecc,mask
# double-bit errors in the middle and at the last element of loads, resumed from vstart after the
# handler clears the error, a masked-off bad word, a corrected single-bit error, and stores that
# read a bad word for a partial write or cover it whole
#include "tb.inc"

.macro inject addr, offset
  csrr a0, vl
  li s8, \addr
  li s9, TB_CTRL
  sd s8, \offset(s9)
.endm

  tb_start
  li s0, TCM + 0x6000
  li s1, TCM + 0x8000

  # element 256 of an e8 load at lmul 8
  inject TCM + 0x6100, 0
  vsetvli s8, x0, e8, m8, tu, mu
load8:
  vle8.v v8, (s0)
  vadd.vi v16, v8, 1
  vse8.v v16, (s1)

  # the last element of an e64 load at lmul 4, with younger work behind it
  inject TCM + 0x64f8, 0
  li s8, 32
  vsetvli x0, s8, e64, m4, tu, mu
  addi s9, s0, 0x400
load64:
  vle64.v v4, (s9)
  vmul.vv v24, v4, v4
  vadd.vv v28, v24, v4
  addi s9, s1, 0x400
  vse64.v v28, (s9)

  # the bad word masked off, then a single-bit error corrected
  inject TCM + 0x6840, 0
  li s8, 0xfffcffff
  vsetivli x0, 1, e32, m1, tu, mu
  vmv.v.x v0, s8
  li s8, 32
  vsetvli x0, s8, e32, m2, tu, mu
  li s9, TCM + 0x6800
  vle32.v v2, (s9), v0.t
  inject TCM + 0x6c08, 8
  vsetivli x0, 16, e16, m1, tu, mu
  li s9, TCM + 0x6c00
  vle16.v v1, (s9)
  csrr a0, vl
  li s9, TB_CTRL
  sd x0, 16(s9)

  # a partial write to a bad word faults, a full-word write replaces it
  inject TCM + 0x8200, 0
  vsetivli x0, 3, e8, m1, tu, mu
  addi s9, s1, 0x201
store8:
  vse8.v v16, (s9)
  inject TCM + 0x8308, 0
  vsetivli x0, 4, e64, m1, tu, mu
  addi s9, s1, 0x300
  vse64.v v16, (s9)
  fence
  li s9, TB_CTRL
  sd x0, 16(s9)
  li s9, TCM + 0x8300
  vle64.v v3, (s9)

  # element 0 of a load at lmul 2 with a masked consumer behind it
  inject TCM + 0x7000, 0
  vsetivli x0, 16, e32, m2, tu, mu
  li s9, TCM + 0x7000
load0:
  vle32.v v6, (s9)
  vmseq.vi v0, v6, 0
  vadd.vi v10, v6, 2, v0.t

  tb_pass
  tb_handler
  .section .data
resume_table: .dword load8, load64, store8, load0, 0
  .section .tcm, "aw"
  .set n, 1
  .rept 512
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 7)
  .set n, n + 1
  .endr
  .space 0x5000
  .set n, 1
  .rept 512
  .dword (n * 0x0123456789abcdef) ^ (n << 3)
  .set n, n + 1
  .endr
