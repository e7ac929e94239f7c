# classes: int,mem,illegal
# an illegal instruction (a register group not aligned to LMUL) between two back-to-back stores:
# the second store waits behind the fault, so it is flushed before any of its words is written,
# and after the handler skips the illegal instruction it writes each element once
#include "tb.inc"
  tb_start
  li s0, TCM
  li a1, 64
  vsetvli x0, a1, e64, m8, ta, mu
  vle64.v v8, (s0)
  vadd.vi v16, v8, 9
  li s1, TCM + 0x4000
  li s2, TCM + 0x4200
  vse64.v v8, (s1)
  .word 0x028804d7
  vse64.v v16, (s2)
  tb_expect_fault 1, 2, 0, 10
  li s3, TCM + 0x4400
  vse64.v v8, (s3)
  .word 0x028804d7
  li a2, 37
  vsetvli x0, a2, e8, m1, ta, mu
  addi s3, s3, 0x205
  vse8.v v16, (s3)
  tb_expect_fault 2, 2, 0, 11
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tcm, "aw"
  .set n, 1
  .rept 64
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 13)
  .set n, n + 1
  .endr
