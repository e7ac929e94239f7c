# classes: int,mem,idx,mul,ecc,axi,axierr
# spike: no
# an older AXI fault and a younger double-bit error in the TCM, in both orders of detection: the
# younger error is found while the older load waits on a slow or hung target, or the older error
# returns first while the younger load waits on a chain of divides. The fault log keeps the older
# fault (cause, source, element and tval), the younger one is reported only when it runs again, and a
# younger error that never runs again is not logged at all
#include "tb.inc"

  .equ HUNG, 0x80120000
  .equ SLOW, 0x80130000

# the log holds \info, \elem, \addr and \written, and is cleared afterwards
  .macro expect_log info, elem, addr, written, code, high=0
  apb_read s1, 0x020
  tb_check s1, \info, \code
  apb_read s1, 0x024
  tb_check s1, \elem, \code + 1
  apb_read s1, 0x028
  tb_check s1, \addr, \code + 2
  apb_read s1, 0x02C
  tb_check s1, \high, \code + 3
  apb_read s1, 0x030
  tb_check s1, \written, \code + 4
  apb_write 0x020, 1
  .endm

  .macro inject offset
  li t5, TCM + \offset
  li t6, TB_CTRL
  sd t5, 0(t6)
  .endm

  .macro clear_errors
  li t6, TB_CTRL + 0x10
  sd x0, 0(t6)
  .endm

  tb_start
  apb_write 0x018, 60000
  apb_write 0x014, 300
  apb_write 0x020, 1
  li s0, TCM + 0x9000
  vsetivli x0, 8, e64, m1, ta, ma
  vid.v v8
  vse64.v v8, (s0)
  fence

  # watchdog abort of the older load, younger load error found first
  inject 0x9010
  li s2, HUNG
  vle64.v v1, (s2)
  vle64.v v2, (s0)
  tb_expect_fault 2, 5, 2, 10
  la t6, fault_log + 16
  ld t5, 0(t6)
  tb_check t5, 5, 11
  ld t5, 8(t6)
  tb_check t5, 0, 12
  expect_log 0x951, 0, 0, 0, 13
  clear_errors
  tb_release HUNG
  tb_wait_quarantine 400, 19

  # the same with a younger partial store on the bad word
  apb_write 0x018, 60000
  li s2, HUNG + 0x1000
  inject 0x9018
  vsetivli x0, 7, e32, m1, ta, ma
  vle64.v v2, (s2)
  vse32.v v8, (s0)
  tb_expect_fault 4, 7, 6, 20
  expect_log 0x951, 0, 0, 0, 21
  clear_errors
  tb_release HUNG + 0x1000
  tb_wait_quarantine 400, 29

  # SLVERR on element 4 of a slow older load, younger load error found first
  apb_write 0x014, 4096
  vsetivli x0, 8, e64, m1, ta, ma
  inject 0x9008
  li s3, SLOW + 0x100
  vle64.v v3, (s3)
  vle64.v v4, (s0)
  tb_expect_fault 6, 5, 1, 30
  expect_log 0x651, 4, (SLOW + 0x120), 0, 31
  clear_errors

  # SLVERR on an older precise store, younger load error found first
  inject 0x9030
  li s3, SLOW
  vse64.v v8, (s3)
  vle64.v v5, (s0)
  tb_expect_fault 8, 5, 6, 40
  expect_log 0x671, 0, SLOW, 8, 41
  clear_errors

  # older error first: the younger indexed load waits on four divides for its offsets
  inject 0x9038
  li t0, 3
  vmv.v.x v9, t0
  vadd.vi v10, v8, 1
  li s3, SLOW + 0x110
  vle64.v v6, (s3)
  vdivu.vv v11, v9, v10
  vdivu.vv v11, v11, v10
  vdivu.vv v11, v11, v10
  vdivu.vv v11, v11, v10
  vand.vi v11, v11, 0
  vsll.vi v12, v8, 3
  vadd.vv v12, v12, v11
  vluxei64.v v7, (s0), v12
  tb_expect_fault 10, 5, 7, 50
  expect_log 0x651, 2, (SLOW + 0x120), 0, 51
  clear_errors

  # an older error above 4 GiB, younger load error found first
  vsetivli x0, 8, e64, m1, ta, ma
  inject 0x9008
  li s3, 0x1234567800
  vle64.v v6, (s3)
  vle64.v v7, (s0)
  tb_expect_fault 12, 5, 1, 55
  expect_log 0x751, 4, 0x34567820, 0, 56, 0x12
  clear_errors

  # an older error in the TCM resumed after the handler clears both errors: the younger error is
  # flushed with the younger load and never reported
  inject 0x9020
  inject 0x9028
  addi s4, s0, 0x10
resumed:
  vle64.v v13, (s4)
  vle64.v v14, (s0)
  tb_expect_fault 13, 5, 2, 60
  expect_log 0x551, 2, (TCM + 0x9020), 0, 61
  vsetivli x0, 8, e64, m1, ta, ma
  vmv.x.s a0, v14
  tb_check a0, 0, 62
  vslidedown.vi v15, v14, 5
  vmv.x.s a0, v15
  tb_check a0, 5, 63
  tb_finish
  tb_handler
  .section .data
  .align 3
resume_table: .dword resumed, 0
  .section .tbcfg
  .ascii "region 0x80120000 0x1000 hang\n"
  .ascii "region 0x80121000 0x1000 hang\n"
  .ascii "region 0x80130120 0x10 slverr\n"
  .ascii "region 0x80130000 0x10 slverr\n"
  .ascii "region 0x1234567820 0x10 decerr\n"
  .ascii "latency 30 40\n"
