# classes: int,mem,ecc,misalign,fixed
# a load faults while younger vsetvli, vsetivli and vector CSR writes have already changed the
# speculative vtype, vl and vxrm; the flush restores them, so the handler, the resumed load and the
# instructions after it see the architectural values
#include "tb.inc"

.macro inject addr
  csrr a0, vl
  li s8, \addr
  li s9, TB_CTRL
  sd s8, 0(s9)
.endm

  tb_start
  li s0, TCM + 0x6000
  li s1, TCM + 0x8000
  li s2, 7

  # resumed: the load comes back at vstart 18 with e32 and vl 24
  inject TCM + 0x6048
  csrwi vxrm, 1
  li s3, 24
  vsetvli x0, s3, e32, m2, tu, mu
resume_load:
  vle32.v v4, (s0)
  vsetivli x0, 3, e8, mf8, ta, ma
  vsetvli x0, s2, e64, m8, tu, mu
  vaadd.vv v8, v16, v24
  vadd.vi v16, v16, 1
  csrr a1, vl
  csrr a2, vtype
  csrr a3, vxrm
  vsetvli x0, s3, e32, m2, tu, mu
  vaadd.vv v6, v4, v4

  # skipped: a misaligned store with younger settings behind it
  csrwi vxrm, 2
  vsetivli x0, 9, e16, m1, tu, mu
  addi s4, s1, 1
  vse16.v v4, (s4)
  vsetvli x0, s2, e8, m4, tu, mu
  vaadd.vv v8, v4, v4
  csrr a4, vl
  csrr a5, vtype
  vaadd.vv v12, v4, v4
  vse8.v v12, (s1)

  tb_pass
  tb_handler
  .section .data
resume_table: .dword resume_load, 0
  .section .tcm, "aw"
  .space 0x6000
  .set n, 1
  .rept 512
  .dword (n * 0x0123456789abcdef) ^ (n << 3)
  .set n, n + 1
  .endr
