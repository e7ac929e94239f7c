# classes: int,mem,axi,stride,idx,axierr
# a strided store whose third element gets SLVERR, then a TCM gather indexed by the destination of an AXI
# load that fails, which must leave the gather's destination unchanged; the fault log, the elements the
# store left alone and a DECERR on the third element of a store with a negative stride are checked too
#include "tb.inc"
  tb_start
  apb_write 0x020, 1
  li s5, 0x80090000
  vsetivli x0, 8, e64, m1, ta, ma
  vmv.v.i v1, 7
  li t0, 8
  vsse64.v v1, (s5), t0
  tb_expect_fault 1, 7, 2, 1
  apb_read s1, 0x030
  tb_expect s1, 0, 2
  tb_expect_flog 0x671, 2, 0x80090010, 3
  ld s1, 8(s5)
  tb_expect s1, 7, 4
  ld s1, 24(s5)
  tb_expect s1, 0, 5
  li t1, 0x80092000
  vle64.v v2, (t1)
  tb_expect_fault 2, 5, 2, 6
  tb_expect_flog 0x651, 2, 0x80092010, 7
  li s0, TCM
  vluxei64.v v3, (s0), v2
  vle64.v v4, (s5)
  tb_expect_fault 3, 5, 2, 8

  # negative stride, DECERR on the third element
  apb_write 0x020, 1
  vsetivli x0, 6, e32, m1, ta, ma
  vid.v v5
  vadd.vi v5, v5, 1
  li s6, 0x80093100
  li s7, -8
  vsse32.v v5, (s6), s7
  tb_expect_fault 4, 7, 2, 9
  apb_read s1, 0x030
  tb_expect s1, 0, 10
  tb_expect_flog 0x771, 2, 0x800930F0, 11
  lw s1, -8(s6)
  tb_expect s1, 2, 12
  lw s1, -24(s6)
  tb_expect s1, 0, 13
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "region 0x80090010 0x8 slverr\n"
  .ascii "region 0x80092010 0x10 slverr\n"
  .ascii "region 0x800930F0 0x4 decerr\n"
