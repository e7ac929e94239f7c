# classes: int,mem,axi,axierr
# a unit-stride AXI load whose groups do not start on a word, with its second 8-beat burst, which
# opens with the shared word 0x80, sent to a target that never answers: the first burst returns, the
# watchdog aborts the load at the first element not written, the abandoned reads keep the port in
# quarantine until the target is released, and the port then reads such a load whole
#include "tb.inc"
  tb_start
  apb_write 0x018, 60000
  apb_write 0x014, 300
  li s0, 0x80740004
  li t0, 64
  vsetvli x0, t0, e32, m4, ta, ma
  vle32.v v16, (s0)
  tb_expect_fault 1, 5, 31, 1
  apb_read s1, 0x020
  tb_expect s1, 0x951, 2
  apb_read s1, 0x024
  tb_expect s1, 31, 3
  apb_read s1, 0x028
  tb_check s1, 0, 4
  apb_read s1, 0x008
  tb_expect_bits s1, 0x1, 0x1, 5
  apb_write 0x020, 1
  tb_release 0x80740080
  tb_wait_quarantine 4000, 6

  # the port works again
  apb_write 0x018, 1024
  apb_write 0x014, 4096
  li s0, 0x80741004
  li t0, 64
  vsetvli x0, t0, e32, m4, ta, ma
  vle32.v v16, (s0)
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "region 0x80740080 0x80 hang\n"
  .ascii "watchdog 1\n"
  .ascii "axi_window 0x80740000 0x1000 prefix\n"
  .ascii "ar 0x80740004 0 2\n"
  .ascii "ar 0x80740008 7 4\n"
  .ascii "ar 0x80740080 7 4\n"
  .ascii "ar 0x80740100 0 2\n"
  .ascii "axi_window 0x80741000 0x1000\n"
  .ascii "ar 0x80741004 0 2\n"
  .ascii "ar 0x80741008 7 4\n"
  .ascii "ar 0x80741080 7 4\n"
  .ascii "ar 0x80741100 0 2\n"
