# classes: int,mem,axi,axierr
# a 128-byte store is one 8-beat write burst to a target that stops taking data after its second beat:
# first the watchdog aborts it, then the response timeout ends the same case. Each ends at element 0 with
# the burst's 16 elements counted as possibly written, the manager sends the rest of the burst with no
# strobe once the target takes data again, and the quarantine ends when the target answers
#include "tb.inc"
  tb_start
  li t0, 512
  vsetvli x0, t0, e8, m8, ta, ma
  vid.v v16
  vsetivli x0, 16, e64, m2, ta, ma

  # watchdog abort
  apb_write 0x018, 60000
  apb_write 0x014, 300
  li s0, 0x800d0000
  vse64.v v16, (s0)
  tb_expect_fault 1, 7, 0, 1
  fence
  apb_read s1, 0x020
  tb_expect s1, 0x971, 2
  apb_read s1, 0x024
  tb_expect s1, 0, 3
  apb_read s1, 0x030
  tb_check s1, 16, 4
  apb_read s1, 0x008
  tb_expect_bits s1, 0x1, 0x1, 5
  apb_write 0x020, 1
  tb_release 0x800d0000
  tb_wait_quarantine 4000, 6

  # response timeout
  apb_write 0x018, 200
  apb_write 0x014, 60000
  li s0, 0x800d1000
  vsetivli x0, 16, e64, m2, ta, ma
  vse64.v v16, (s0)
  tb_expect_fault 2, 7, 0, 7
  fence
  apb_read s1, 0x020
  tb_expect s1, 0x871, 8
  apb_read s1, 0x030
  tb_check s1, 16, 9
  apb_write 0x020, 1
  tb_release 0x800d1000
  tb_wait_quarantine 4000, 10

  # the port works again
  apb_write 0x018, 1024
  li s0, 0x800d2000
  vse64.v v16, (s0)
  vle64.v v4, (s0)
  fence
  ld a0, 8(s0)
  tb_check a0, 0x0f0e0d0c0b0a0908, 11
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "axi_burst_beats 8\n"
  .ascii "region 0x800d0000 0x1000 hangdata\n"
  .ascii "region 0x800d1000 0x1000 hangdata\n"
  .ascii "watchdog 1\n"
  .ascii "axi_window 0x800d0000 0x3000\n"
  .ascii "aw 0x800d0000 7 4\n"
  .ascii "aw 0x800d1000 7 4\n"
  .ascii "aw 0x800d2000 7 4\n"
  .ascii "ar 0x800d2000 7 4\n"
