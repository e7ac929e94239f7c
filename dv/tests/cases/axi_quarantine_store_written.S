# classes: int,mem,stride,idx,seg,axi,axierr
# A load to a target that never answers times out and the port stays in quarantine. Every store refused
# there sends no transaction and reports source 10 with FLOG_WRITTEN 0, because nothing from the refused
# element on is written: unit-stride, strided, indexed and segment forms, one whose first element is masked
# off, one whose first elements go to the TCM, and a posted strided store of 8 elements. Refusals count in no
# ERRCNT entry and set no IRQ_STATUS bit
#include "tb.inc"

  .macro expect_refused count, cause, elem, addr, code
  tb_expect_fault \count, \cause, \elem, \code
  apb_read a0, 0x020
  tb_check a0, (0xA01 | (\cause << 4)), (\code + 1)
  apb_read a0, 0x024
  tb_check a0, \elem, (\code + 2)
  apb_read a0, 0x028
  tb_check a0, \addr, (\code + 3)
  apb_read a0, 0x030
  tb_check a0, 0, (\code + 4)
  apb_write 0x020, 1
  .endm

  .macro tb_check_reg ra, rb, code
  beq \ra, \rb, .Lcheckreg\@
  la t5, first_failure
  ld t6, 0(t5)
  bnez t6, .Lcheckreg\@
  li t6, \code
  sd t6, 0(t5)
.Lcheckreg\@:
  .endm

  tb_start
  apb_write 0x018, 200
  li s10, 4
  vsetvli x0, s10, e64, m1, ta, ma
  vid.v v1
  vadd.vi v1, v1, 1
  vsll.vi v4, v1, 4

  # timeout
  li s0, 0x22000000
  vle64.v v2, (s0)
  tb_expect_fault 1, 5, 0, 10
  apb_write 0x020, 1
  apb_write 0x00C, 0x3f
  apb_read s5, 0x058
  apb_read s6, 0x05C
  apb_read s7, 0x060

  # unit-stride and strided stores
  li s1, 0x80080200
  vse64.v v1, (s1)
  expect_refused 2, 7, 0, 0x80080200, 20
  li s2, 32
  vsse64.v v1, (s1), s2
  expect_refused 3, 7, 0, 0x80080200, 30

  # indexed and segment stores
  vsuxei64.v v1, (s1), v4
  expect_refused 4, 7, 0, 0x80080210, 40
  vsetvli x0, s10, e32, m1, ta, ma
  vsseg2e32.v v1, (s1)
  expect_refused 5, 7, 0, 0x80080200, 50

  # element 0 masked off
  vsetvli x0, s10, e64, m1, ta, ma
  vmv.v.i v0, 14
  vse64.v v1, (s1), v0.t
  expect_refused 6, 7, 1, 0x80080208, 60

  # elements 0 and 1 in the TCM, element 2 refused
  li s3, TCM + 0x1000
  li s4, 0x10000
  vsse64.v v1, (s3), s4
  expect_refused 7, 7, 2, 0x10021000, 70
  ld a0, 0(s3)
  tb_check a0, 1, 71

  # loads
  vle64.v v3, (s1)
  expect_refused 8, 5, 0, 0x80080200, 80
  vlse64.v v3, (s1), s2
  expect_refused 9, 5, 0, 0x80080200, 90

  # posted strided store of 8 elements
  apb_write 0x004, 3
  li s10, 8
  vsetvli x0, s10, e64, m1, ta, ma
  li s2, 64
  vsse64.v v1, (s1), s2
  expect_refused 10, 7, 0, 0x80080200, 110
  apb_write 0x004, 2

  # no counter or interrupt for a refusal
  apb_read a0, 0x058
  tb_check_reg a0, s5, 120
  apb_read a0, 0x05C
  tb_check_reg a0, s6, 121
  apb_read a0, 0x060
  tb_check_reg a0, s7, 122
  apb_read a0, 0x00C
  tb_check a0, 0, 123

  # nothing reached the bus
  tb_axi_count a0, 0x80080200, 0x70
  tb_check a0, 0, 100
  tb_axi_count a0, 0x80080200, 0x68
  tb_check a0, 0, 101
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "region 0x22000000 0x1000 hang\n"
  .ascii "axi_window 0x80080000 0x1000\n"
