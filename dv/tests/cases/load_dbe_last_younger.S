# classes: int,mem,ecc
# a load whose last read finds a double-bit error, with a younger add on its destination, a younger
# independent add and a younger load waiting behind it: the load faults at its last element and none of
# the younger instructions writes a register (the harness compares every register with the model at the
# fault)
#include "tb.inc"
  tb_start
  li s0, TCM
  li s1, TCM + 0x200
  li a1, 64
  vsetvli x0, a1, e64, m8, ta, mu
  vle64.v v16, (s1)
  vmv.v.i v8, 0
  vmv.v.i v24, 0
  vsetivli x0, 8, e64, m1, ta, mu
  vmv.v.i v2, 3
  vmv.v.i v3, 4

  li s8, TB_CTRL
  li t1, TCM + 0x1f8
  sd t1, 0(s8)
  vsetvli x0, a1, e64, m8, ta, mu
load:
  vle64.v v8, (s0)
  vadd.vv v16, v8, v8
  vle64.v v24, (s1)
  vsetivli x0, 8, e64, m1, ta, mu
  vadd.vv v2, v3, v3
  tb_expect_fault 1, 5, 63, 10
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tcm, "aw"
  .set n, 1
  .rept 128
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 17)
  .set n, n + 1
  .endr
