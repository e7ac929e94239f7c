# classes: int,mem,axi,axierr
# response timeouts on a load, on a store burst and on a three-beat store burst whose target stops taking
# data: each ends as an access fault at the first element with AXI_TIMEOUT status and interrupt, and the
# quarantine refuses new accesses until the target answers
#include "tb.inc"
  tb_start
  apb_write 0x018, 200
  vsetivli x0, 8, e64, m1, ta, ma
  vmv.v.i v1, 9

  # load
  li s5, 0x0
  vle64.v v2, (s5)
  tb_expect_fault 1, 5, 0, 10
  apb_read s1, 0x00C
  tb_expect s1, 0x2, 11
  apb_read s1, 0x020
  tb_expect s1, 0x851, 12
  apb_read s1, 0x040 + 4 * 8
  tb_expect s1, 1, 13
  apb_read s1, 0x040 + 4 * 9
  tb_expect s1, 0, 14
  apb_read s1, 0x008
  tb_expect_bits s1, 0x1, 0x1, 15

  # refused during the quarantine
  apb_write 0x020, 1
  li s7, 0x80096000
  vle64.v v3, (s7)
  tb_expect_fault 2, 5, 0, 16
  apb_read s1, 0x020
  tb_check s1, 0xA51, 17
  apb_read s1, 0x040 + 4 * 7
  tb_expect s1, 0, 18

  # the interrupt follows IRQ_ENABLE and the W1C status
  apb_write 0x010, 0x0
  apb_read s1, 0x00C
  tb_expect s1, 0x2, 19
  apb_write 0x010, 0x7
  apb_read s1, 0x00C
  apb_write 0x00C, 0x2
  apb_read s1, 0x00C
  tb_expect s1, 0x0, 20
  tb_release 0x0
  tb_wait_quarantine 2000, 21

  # store burst: the burst is abandoned, its eight elements may have been written
  apb_write 0x020, 1
  li s5, 0x80097000
  vse64.v v1, (s5)
  tb_expect_fault 3, 7, 0, 30
  fence
  apb_read s1, 0x00C
  tb_expect s1, 0x2, 31
  apb_read s1, 0x020
  tb_expect s1, 0x871, 32
  apb_read s1, 0x028
  tb_expect s1, 0x80097000, 33
  apb_read s1, 0x030
  tb_expect s1, 8, 34
  apb_read s1, 0x008
  tb_expect_bits s1, 0x5, 0x5, 35
  tb_release 0x80097000
  tb_wait_quarantine 2000, 36

  # three-beat burst whose third beat is never taken: the beat is held until the target takes it
  apb_write 0x00C, 0x2
  apb_write 0x020, 1
  vsetivli x0, 4, e64, m1, ta, ma
  li s5, 0x80098008
  vse64.v v1, (s5)
  tb_expect_fault 4, 7, 0, 40
  fence
  apb_read s1, 0x020
  tb_expect s1, 0x871, 41
  apb_read s1, 0x028
  tb_expect s1, 0x80098008, 42
  apb_read s1, 0x008
  tb_expect_bits s1, 0x1, 0x1, 43
  tb_release 0x80098000
  tb_wait_quarantine 2000, 44
  apb_read s1, 0x040 + 4 * 8
  tb_expect s1, 3, 45

  # the port works again
  li s9, 0x80099000
  vse64.v v1, (s9)
  vle64.v v4, (s9)
  fence
  ld s1, 8(s9)
  tb_expect s1, 9, 46
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "region 0x0 0x1000 hang\n"
  .ascii "region 0x80096000 0x1000 decerr\n"
  .ascii "region 0x80097000 0x1000 hang\n"
  .ascii "region 0x80098000 0x1000 hangdata\n"
