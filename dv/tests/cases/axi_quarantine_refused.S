# classes: int,mem,stride,axi,axierr
# a load to a target that never answers times out, and the port stays in quarantine to the end: a strided
# store and a load to answering ranges are refused at their first AXI element, TCM elements before it are
# performed, a fault-only-first load trims vl there, and TCM accesses go on
#include "tb.inc"
  tb_start
  apb_write 0x018, 200
  vsetivli x0, 4, e64, m1, ta, ma
  vmv.v.i v1, 7
  li s5, 0x80080200
  vse64.v v1, (s5)
  fence

  # timeout
  li s6, 0x22000000
  vle64.v v2, (s6)
  tb_expect_fault 1, 5, 0, 10
  apb_read s1, 0x008
  tb_expect_bits s1, 0x1, 0x1, 11
  apb_write 0x020, 1

  # strided store to an answering range, refused at element 0
  vsetivli x0, 4, e32, m1, ta, ma
  vmv.v.i v3, 9
  li s7, 0x80080238
  li t0, 4
  vsse32.v v3, (s7), t0
  tb_expect_fault 2, 7, 0, 12
  tb_expect_flog 0xA71, 0, 0x80080238, 13
  lwu s1, 0x38(s5)
  tb_expect s1, 0, 14

  # TCM elements 0 and 1 performed, element 2 outside the TCM refused
  vsetivli x0, 4, e64, m1, ta, ma
  li s8, TCM + 0x1000
  li t0, 0x10000
  vsse64.v v1, (s8), t0
  tb_expect_fault 3, 7, 2, 15
  tb_expect_flog 0xA71, 2, 0x10021000, 16
  ld s1, 0(s8)
  tb_expect s1, 7, 17
  li s9, TCM + 0x11000
  ld s1, 0(s9)
  tb_expect s1, 7, 18

  # load and fault-only-first load
  vle64.v v4, (s5)
  tb_expect_fault 4, 5, 0, 19
  li s10, TCM + 0x1fff0
  vle64ff.v v5, (s10)
  csrr s1, vl
  tb_expect s1, 2, 20
  apb_read s1, 0x008
  tb_expect_bits s1, 0x1, 0x1, 21

  # TCM load and store
  vsetivli x0, 4, e64, m1, ta, ma
  li s11, TCM + 0x2000
  vse64.v v1, (s11)
  vle64.v v6, (s11)
  vmseq.vi v7, v6, 7
  vcpop.m s1, v7
  tb_expect s1, 4, 22
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "region 0x22000000 0x1000 hang\n"
