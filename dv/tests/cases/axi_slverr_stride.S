# classes: int,mem,axi,stride,idx,axierr
# a strided store whose third element gets SLVERR, then a TCM gather indexed by the destination of an AXI
# load that fails, which must leave the gather's destination unchanged
#include "tb.inc"
  tb_start
  li s5, 0x80090000
  vsetivli x0, 8, e64, m1, ta, ma
  vmv.v.i v1, 7
  li t0, 8
  vsse64.v v1, (s5), t0
  li t1, 0x80092000
  vle64.v v2, (t1)
  li s0, TCM
  vluxei64.v v3, (s0), v2
  vle64.v v4, (s5)
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "region 0x80090010 0x8 slverr\n"
  .ascii "region 0x80092010 0x10 slverr\n"
