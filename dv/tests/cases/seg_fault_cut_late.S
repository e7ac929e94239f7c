# classes: int,mem,ecc,seg
# spike: no
# an eight-field segment load at EEW 8 with a double-bit error on segment 1, whose group holds 32
# segments. Its fields below the fault are written from the hold entries of the group's field ops,
# so the load ends only after the walk of the whole group, above the fault report bound
#include "tb.inc"
  tb_start
  li s0, TCM + 0xF000
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  vid.v v8
  vse64.v v8, (s0)
  fence
  li t5, TCM + 0xF008
  li t6, TB_CTRL
  sd t5, 0(t6)
  li t0, 64
  vsetvli x0, t0, e8, m1, ta, ma
  vlseg8e8.v v8, (s0)
  tb_expect_fault 1, 5, 1, 10
  li t6, TB_CTRL + 0x10
  sd x0, 0(t6)
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "tcm_fault_latency\n"
