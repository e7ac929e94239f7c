# classes: int,mem,axi,axierr
# harness: --reset-at 6000
# then: periph_reset_regs.S
# leaves every writable register away from its reset value and the fault log, status and counters set, then
# keeps AXI and register traffic going until the harness resets the design
#include "tb.inc"
  tb_start
  apb_write 0x004, 0x3
  apb_write 0x010, 0x3f
  apb_write 0x014, 777
  apb_write 0x018, 555
  vsetivli x0, 8, e64, m1, ta, ma
  li s5, 0x80090000
  vle64.v v1, (s5)
  tb_expect_fault 1, 5, 0, 1
  apb_read s1, 0x020
  tb_expect s1, 0x651, 2

  li s2, 100000
  li s6, 0x800D0000
  li s7, TCM + 0x4000
loop:
  vle64.v v2, (s6)
  vadd.vi v2, v2, 1
  vse64.v v2, (s6)
  vse64.v v2, (s7)
  apb_read s1, 0x008
  apb_write 0x0C0, 0
  apb_read s1, 0x0D0
  addi s2, s2, -1
  bnez s2, loop
  tb_fail 3
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "region 0x80090000 0x1000 slverr\n"
  .ascii "latency 10 30\n"
