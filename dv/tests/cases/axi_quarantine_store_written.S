# classes: int,mem,stride,axi,axierr
# spike: no
# a store refused in quarantine counts nothing in FLOG_WRITTEN: after a read timeout, a unit-stride store
# of one two-beat burst and a strided store are each refused at element 0 with no bus transaction
#include "tb.inc"
  tb_start
  apb_write 0x018, 200

  # read timeout
  vsetivli x0, 4, e64, m1, ta, ma
  li s0, 0x22000000
  vle64.v v1, (s0)
  tb_expect_fault 1, 5, 0, 10
  apb_write 0x020, 1

  # unit-stride store, one burst
  vid.v v2
  li s1, 0x90010000
  vse64.v v2, (s1)
  tb_expect_fault 2, 7, 0, 20
  apb_read s2, 0x030
  tb_check s2, 0, 22
  tb_expect_flog 0xA71, 0, 0x90010000, 21

  # strided store
  li s3, 0x90011000
  li t1, 64
  vsse64.v v2, (s3), t1
  tb_expect_fault 3, 7, 0, 30
  apb_read s2, 0x030
  tb_check s2, 0, 32
  tb_expect_flog 0xA71, 0, 0x90011000, 31
  apb_read s2, 0x008
  tb_expect_bits s2, 0x1, 0x1, 33
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "region 0x22000000 0x1000 hang\n"
  .ascii "axi_window 0x90010000 0x2000\n"
