# classes: int,mem,axi,axierr
# harness: --reset-at 5000
# then: reset_after_quarantine.S
# a load from a target that never answers times out and leaves the port in quarantine, which only a reset
# ends; TCM traffic goes on until the harness resets the design with the read still open
#include "tb.inc"
  tb_start
  apb_write 0x018, 96
  li s2, 0x80097000
  vsetivli x0, 4, e64, m1, ta, ma
  vle64.v v1, (s2)
  tb_expect_fault 1, 5, 0, 1
  apb_read s3, 0x008
  tb_expect_bits s3, 1, 1, 2

  li s0, TCM
  li s1, TCM + 0x8000
  li s4, 100000
1:
  vsetvli a0, x0, e32, m4, ta, ma
  vle32.v v4, (s0)
  vadd.vi v8, v4, 1
  vse32.v v8, (s1)
  addi s4, s4, -1
  bnez s4, 1b
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "region 0x80097000 0x1000 hang\n"
