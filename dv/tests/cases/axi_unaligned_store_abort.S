# classes: int,mem,axi,axierr
# a unit-stride store whose groups do not start on a word is one 8-beat write burst with three shared
# words to a target that stops taking data after its second beat: the watchdog aborts it at element 0
# with the burst's 31 elements counted as possibly written, the manager sends the rest of the burst with
# no strobe once the target takes data again, and the port then writes such a store whole
#include "tb.inc"
  tb_start
  li t0, 512
  vsetvli x0, t0, e8, m8, ta, ma
  vid.v v16
  vadd.vi v16, v16, 3

  apb_write 0x018, 60000
  apb_write 0x014, 300
  li s0, 0x800d0004
  li t0, 32
  vsetvli x0, t0, e32, m8, ta, ma
  vse32.v v16, (s0)
  tb_expect_fault 1, 7, 0, 1
  fence
  apb_read s1, 0x020
  tb_expect s1, 0x971, 2
  apb_read s1, 0x024
  tb_expect s1, 0, 3
  apb_read s1, 0x030
  tb_check s1, 31, 4
  apb_read s1, 0x008
  tb_expect_bits s1, 0x1, 0x1, 5
  apb_write 0x020, 1
  tb_release 0x800d0000
  tb_wait_quarantine 4000, 6

  # the port works again
  apb_write 0x018, 1024
  apb_write 0x014, 4096
  li s0, 0x800d2004
  li t0, 32
  vsetvli x0, t0, e32, m8, ta, ma
  vse32.v v16, (s0)
  fence
  li s0, 0x800d2040
  ld a0, 0(s0)
  tb_check a0, 0x464544434241403f, 7
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "axi_burst_beats 8\n"
  .ascii "region 0x800d0000 0x1000 hangdata\n"
  .ascii "watchdog 1\n"
  .ascii "axi_window 0x800d0000 0x3000\n"
  .ascii "aw 0x800d0000 7 4\n"
  .ascii "aw 0x800d2000 7 4\n"
  .ascii "aw 0x800d2080 0 3\n"
