# classes: int,mem,ecc,axi,axierr
# spike: no
# an older AXI load that fails on element 4 and a younger TCM load whose element 0 holds a
# double-bit error, which is found while the older load waits: the log names the older fault with
# source 6 (SLVERR) or 7 (DECERR), its element and tval, and not the younger error's source, and
# likewise behind a failing store, a misaligned load, a watchdog abort and a response timeout
#include "tb.inc"

  .macro expect_log info, elem, addr, code
  apb_read s1, 0x020
  tb_check s1, \info, \code
  apb_read s1, 0x024
  tb_check s1, \elem, \code + 1
  apb_read s1, 0x028
  tb_check s1, \addr, \code + 2
  apb_write 0x020, 1
  .endm

  .macro case older, younger_word, younger_elem, info, elem, addr, count, code
  li t5, TCM + \younger_word
  li t6, TB_CTRL
  sd t5, 0(t6)
  li s3, \older
  vle64.v v6, (s3)
  vle64.v v7, (s0)
  tb_expect_fault \count, 5, \younger_elem, \code
  expect_log \info, \elem, \addr, \code + 1
  li t6, TB_CTRL + 0x10
  sd x0, 0(t6)
  .endm

  tb_start
  apb_write 0x020, 1
  li s0, TCM + 0x9000
  vsetivli x0, 8, e64, m1, ta, ma
  vid.v v8
  vse64.v v8, (s0)
  fence

  case 0x80140000, 0x9000, 0, 0x651, 4, 0x80140020, 2, 10
  case 0x80150000, 0x9000, 0, 0x751, 4, 0x80150020, 4, 20
  case 0x80140000, 0x9008, 1, 0x651, 4, 0x80140020, 6, 30

  # the same behind a precise store whose first burst fails
  li t5, TCM + 0x9000
  li t6, TB_CTRL
  sd t5, 0(t6)
  li s3, 0x80160000
  vse64.v v8, (s3)
  vle64.v v7, (s0)
  tb_expect_fault 8, 5, 0, 40
  expect_log 0x671, 0, 0x80160000, 41
  li t6, TB_CTRL + 0x10
  sd x0, 0(t6)

  # the same behind a misaligned strided load that faults on element 1
  li t5, TCM + 0x9000
  li t6, TB_CTRL
  sd t5, 0(t6)
  li s3, TCM + 0x9100
  li s4, 0x101
  vlse64.v v6, (s3), s4
  vle64.v v7, (s0)
  tb_expect_fault 10, 5, 0, 50
  expect_log 0x241, 1, (TCM + 0x9201), 51
  li t6, TB_CTRL + 0x10
  sd x0, 0(t6)

  # the same behind a watchdog abort, source 9, and behind a response timeout, source 8
  apb_write 0x018, 60000
  apb_write 0x014, 200
  li t5, TCM + 0x9000
  li t6, TB_CTRL
  sd t5, 0(t6)
  li s3, 0x80170000
  vle64.v v6, (s3)
  vle64.v v7, (s0)
  tb_expect_fault 12, 5, 0, 60
  expect_log 0x951, 0, 0, 61
  li t6, TB_CTRL + 0x10
  sd x0, 0(t6)
  tb_release 0x80170000
  tb_wait_quarantine 1000, 62

  apb_write 0x014, 4096
  apb_write 0x018, 200
  li t5, TCM + 0x9000
  li t6, TB_CTRL
  sd t5, 0(t6)
  li s3, 0x80180000
  vle64.v v6, (s3)
  vle64.v v7, (s0)
  tb_expect_fault 14, 5, 0, 70
  expect_log 0x851, 0, 0x80180000, 71
  li t6, TB_CTRL + 0x10
  sd x0, 0(t6)
  tb_release 0x80180000
  tb_wait_quarantine 1000, 72
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "region 0x80140020 0x10 slverr\n"
  .ascii "region 0x80150020 0x10 decerr\n"
  .ascii "region 0x80160000 0x10 slverr\n"
  .ascii "region 0x80170000 0x1000 hang\n"
  .ascii "region 0x80180000 0x1000 hang\n"
  .ascii "latency 30 40\n"
