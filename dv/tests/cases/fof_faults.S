# classes: int,mem,fof,pmp
# fault-only-first loads that fault at element 0 and that trim vl at a later element
#include "tb.inc"
  tb_start
  li t0, ((TCM + 0x4000) >> 2) | 0x1ff
  csrw pmpaddr0, t0
  li t0, -1
  csrw pmpaddr7, t0
  li t0, 0x1f00000000000018
  csrw pmpcfg0, t0
  li t0, 0x1800
  csrc mstatus, t0
  la t0, user
  csrw mepc, t0
  mret
user:
  li s0, TCM + 0x4000
  vsetivli x0, 16, e32, m1, ta, ma
  vle32ff.v v4, (s0)
  csrr a0, vl
  li s0, TCM + 0x3ff0
  vle32ff.v v4, (s0)
  csrr a1, vl
  vsetivli x0, 16, e32, m1, ta, ma
  li s0, TCM + 0x3fc0
  vle32ff.v v5, (s0)
  csrr a2, vl
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
