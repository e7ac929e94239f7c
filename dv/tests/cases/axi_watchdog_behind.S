# classes: int,mem,axi,axierr,mul
# a load from a target that never answers waits behind a long chain of divides with a budget of 64 cycles;
# the watchdog counts only while the load is the oldest, so the abort comes 64 to 96 cycles after the
# divides retire
#include "tb.inc"
  tb_start
  apb_write 0x018, 60000
  apb_write 0x014, 64
  li t6, 64
  vsetvli x0, t6, e64, m8, ta, ma
  vid.v v16
  vadd.vi v16, v16, 7
  vmv.v.i v24, 3
  vdivu.vv v8, v16, v24
  vdivu.vv v8, v8, v24
  vdivu.vv v16, v8, v24
  vdivu.vv v16, v16, v24
  li s5, 0x0
  vle64.v v24, (s5)
  tb_expect_fault 1, 5, 0, 1
  apb_read s1, 0x020
  tb_expect s1, 0x951, 2
  apb_read s1, 0x040 + 4 * 9
  tb_expect s1, 1, 3
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "region 0x0 0x1000 hang\n"
  .ascii "watchdog 1\n"
