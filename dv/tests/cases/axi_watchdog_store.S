# classes: int,mem,axi,stride,axierr
# a strided store whose fourth element never gets a write response: the watchdog aborts it, the abandoned
# write is counted as possibly written, store drained rises so a fence completes, and the quarantine holds
# until the response comes
#include "tb.inc"
  tb_start
  apb_write 0x018, 60000
  apb_write 0x014, 300

  # elements 0 to 2 go to 0x3000, 0x2000 and 0x1000, element 3 to address 0, whose target never responds
  vsetivli x0, 4, e64, m1, ta, ma
  vmv.v.i v1, 5
  li s5, 0x3000
  li s6, -4096
  vsse64.v v1, (s5), s6
  tb_expect_fault 1, 7, 3, 10
  fence
  apb_read s1, 0x00C
  tb_expect s1, 0x1, 11
  apb_read s1, 0x020
  tb_expect s1, 0x971, 12
  apb_read s1, 0x024
  tb_expect s1, 3, 13
  apb_read s1, 0x028
  tb_expect s1, 0, 14
  apb_read s1, 0x030
  tb_expect s1, 1, 15
  apb_read s1, 0x040 + 4 * 9
  tb_expect s1, 1, 16
  apb_read s1, 0x008
  tb_expect_bits s1, 0x5, 0x5, 17

  # stores during the quarantine fail at once, TCM stores complete
  apb_write 0x020, 1
  li s7, 0x80094000
  vse64.v v1, (s7)
  tb_expect_fault 2, 7, 0, 20
  apb_read s1, 0x020
  tb_check s1, 0xA71, 21
  li s8, TCM + 0x800
  vse64.v v1, (s8)
  fence

  # the late response ends the quarantine, and AXI stores work again
  tb_release 0x0
  tb_wait_quarantine 2000, 30
  li s9, 0x80095000
  vse64.v v1, (s9)
  fence
  ld s1, 0(s9)
  tb_expect s1, 5, 31
  ld s1, 0(s5)
  tb_expect s1, 5, 32
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "region 0x0 0x1000 hang\n"
  .ascii "region 0x80094000 0x1000 slverr\n"
  .ascii "watchdog\n"
