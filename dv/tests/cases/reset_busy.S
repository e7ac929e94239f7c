# classes: int,mem
# harness: --reset-at 3000
# then: reset_first.S
# keeps loads, stores and subordinate traffic going until the harness resets the design
#include "tb.inc"
  tb_start
  li s0, TCM
  li s1, TCM + 0x8000
  li s2, 100000
loop:
  vsetvli a0, x0, e32, m4, ta, ma
  vle32.v v4, (s0)
  vadd.vi v8, v4, 1
  vse32.v v8, (s1)
  addi s2, s2, -1
  bnez s2, loop
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
