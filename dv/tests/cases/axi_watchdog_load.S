# classes: int,mem,axi,stride,axierr
# a strided load whose fourth element never gets an answer: the watchdog aborts it at that element, a fence
# completes, the port stays in quarantine until the target answers late, and AXI loads during the quarantine
# fail at once without reaching the bus
#include "tb.inc"
  tb_start

  # the watchdog, not the response timeout, must end the load
  apb_write 0x018, 60000
  apb_write 0x014, 300
  apb_read s1, 0x014
  tb_expect s1, 300, 1
  apb_read s1, 0x018
  tb_expect s1, 60000, 2

  # elements 0 to 2 read 0x3000, 0x2000 and 0x1000, element 3 reads address 0, whose target hangs
  vsetivli x0, 4, e64, m1, ta, ma
  vmv.v.i v1, 7
  li s5, 0x3000
  li s6, -4096
  vlse64.v v1, (s5), s6
  tb_expect_fault 1, 5, 3, 10
  fence
  apb_read s1, 0x00C
  tb_expect s1, 0x1, 11
  apb_read s1, 0x020
  tb_expect s1, 0x951, 12
  apb_read s1, 0x024
  tb_expect s1, 3, 13
  apb_read s1, 0x028
  tb_expect s1, 0, 14
  apb_read s1, 0x02C
  tb_expect s1, 0, 15
  apb_read s1, 0x030
  tb_expect s1, 0, 16
  apb_read s1, 0x040 + 4 * 9
  tb_expect s1, 1, 17
  apb_read s1, 0x040 + 4 * 8
  tb_expect s1, 0, 18
  apb_read s1, 0x008
  tb_expect_bits s1, 0x1, 0x1, 19

  # refused during the quarantine: the fault log names the quarantine, not the SLVERR the target would give
  apb_write 0x020, 1
  li s7, 0x80094000
  vle64.v v2, (s7)
  tb_expect_fault 2, 5, 0, 20
  apb_read s1, 0x020
  tb_check s1, 0xA51, 21
  apb_read s1, 0x040 + 4 * 6
  tb_expect s1, 0, 22
  apb_read s1, 0x008
  tb_expect_bits s1, 0x1, 0x1, 23

  # TCM accesses go on
  li s8, TCM + 0x400
  vse64.v v1, (s8)
  vle64.v v3, (s8)

  # the target answers late, which ends the quarantine
  tb_release 0x0
  tb_wait_quarantine 2000, 30
  apb_write 0x00C, 0x1
  apb_read s1, 0x00C
  tb_expect s1, 0, 31
  li s9, 0x80095000
  vle64.v v4, (s9)
  tb_expect_fault 2, 5, 0, 32
  apb_write 0x020, 1
  vle64.v v2, (s7)
  tb_expect_fault 3, 5, 0, 33
  apb_read s1, 0x020
  tb_expect s1, 0x651, 34
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "region 0x0 0x1000 hang\n"
  .ascii "region 0x80094000 0x1000 slverr\n"
  .ascii "watchdog\n"
