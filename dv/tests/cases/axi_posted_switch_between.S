# classes: int,mem,axi,axierr
# spike: no
# posted writes are switched off between two stores, once the four bursts of the first are taken
# and while they are still open. The first store completes posted with every element written. The
# second, whose first sixteen elements form a burst just below the TCM that gets SLVERR and whose
# last sixteen fall in TCM words 0 to 15, is precise and traps at element 0 with the TCM words
# unchanged
#include "tb.inc"
  tb_start
  apb_write 0x020, 1
  apb_write 0x004, 0x3
  li t6, 64
  vsetvli x0, t6, e64, m8, ta, ma
  vid.v v8
  vadd.vi v8, v8, 1
  li s5, 0x800E0000
  li t6, 32
  li s6, TCM - 128
  vse64.v v8, (s5)
  vsetvli x0, t6, e64, m4, ta, ma
  vse64.v v8, (s6)
  tb_expect_fault 1, 7, 0, 10
  apb_read s1, 0x004
  tb_expect s1, 0x2, 11
  apb_read s1, 0x030
  tb_expect s1, 16, 12
  tb_expect_flog 0x671, 0, 0x0FFFFF80, 13

  # the first store wrote elements 1 to 64
  li s2, 1
1:
  ld s1, 0(s5)
  tb_expect_reg s1, s2, 14
  addi s5, s5, 8
  addi s2, s2, 1
  li t5, 65
  bltu s2, t5, 1b

  # TCM words 0 to 15 are unchanged
  li s2, TCM
  li s4, 16
2:
  ld s1, 0(s2)
  li t5, 0x5A5A000000000000
  tb_expect_reg s1, t5, 15
  addi s2, s2, 8
  addi s4, s4, -1
  bnez s4, 2b
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tcm, "aw"
  .rept 16
  .dword 0x5A5A000000000000
  .endr
  .section .tbcfg
  .ascii "region 0x0FFFFF80 0x80 slverr\n"
  .ascii "latency 60 60\n"
  .ascii "outstanding 0 3\n"
  .ascii "apb_on aw 0x800E0180 0x004 0x2\n"
