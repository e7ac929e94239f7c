# classes: int,mem,ecc
# a vsse32.v (stride 8, one partial word per element) with a double-bit error under its word 5,
# followed by a chained vse64.v and a vse8.v. The first store faults at element 5, which reads
# that word, the words of the stores behind it that
# already followed it into the bank queues are dropped (the harness compares the TCM at the fault),
# and the store resumed from element 5 after the error is cleared writes each element once
#include "tb.inc"
  tb_start
  li s0, TCM
  li a1, 64
  vsetvli x0, a1, e64, m8, ta, mu
  vle64.v v8, (s0)
  vadd.vi v16, v8, 3
  li s1, TCM + 0x4000
  li s2, TCM + 0x4200
  li s3, TCM + 0x4403
  li t0, TB_CTRL
  li t1, TCM + 0x4028
  sd t1, 0(t0)
  li a3, 8
  vsetvli x0, a1, e32, m4, ta, mu
store:
  vsse32.v v8, (s1), a3
  vsetvli x0, a1, e64, m8, ta, mu
  vse64.v v16, (s2)
  li a2, 29
  vsetvli x0, a2, e8, m1, ta, mu
  vse8.v v16, (s3)
  tb_expect_fault 1, 7, 5, 10
  vsetvli x0, a1, e64, m8, ta, mu
  vle64.v v24, (s1)
  tb_pass
  tb_handler
  .section .data
resume_table: .dword store, 0
  .section .tcm, "aw"
  .set n, 1
  .rept 64
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 9)
  .set n, n + 1
  .endr
