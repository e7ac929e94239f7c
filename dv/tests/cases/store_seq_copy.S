# classes: int,mem
# a copy loop whose loads read words that the store before them writes: each load waits for that
# store's words to enter their bank queues and reads the new values, while the stores follow each
# other in the bank queues behind the loads' checks
#include "tb.inc"
  tb_start
  li s0, TCM
  li s1, TCM + 0x4000
  li a1, 64
  li s5, 4
loop:
  vsetvli x0, a1, e64, m8, ta, mu
  vle64.v v8, (s0)
  vadd.vi v8, v8, 7
  vse64.v v8, (s1)
  addi s2, s1, 24
  vle64.v v16, (s2)
  addi s3, s1, 0x200
  vse64.v v16, (s3)
  li a2, 100
  vsetvli x0, a2, e8, m8, ta, mu
  addi s4, s1, 0x1f5
  vle8.v v24, (s4)
  vse8.v v24, (s0)
  addi s1, s1, 0x400
  addi s5, s5, -1
  bnez s5, loop
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tcm, "aw"
  .set n, 1
  .rept 64
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 11)
  .set n, n + 1
  .endr
