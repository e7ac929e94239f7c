# classes: int,mem,axi,stride
# harness: --reset-at 4000
# then: periph_reset_regs.S
# register writes, AXI and TCM traffic until the harness resets the design, with every port offered a
# transfer in each cycle of the reset: an instruction, a commit, subordinate reads and writes into the
# compared TCM range, AXI responses and APB writes, none of which may be taken
#include "tb.inc"
  tb_start
  li s0, TCM
  li s1, TCM + 0x8000
  li s2, 0x800C0000
  li s3, 100000
  li s4, 24
  apb_write 0x014, 777
  apb_write 0x018, 333
  apb_write 0x010, 0x3f
1:
  vsetvli a0, x0, e64, m4, ta, ma
  vle64.v v4, (s0)
  vadd.vi v8, v4, 3
  vse64.v v8, (s2)
  vlse64.v v12, (s2), s4
  vse64.v v12, (s1)
  addi s3, s3, -1
  bnez s3, 1b
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "reset_noise\n"
