# classes: int,mem,ecc,stride
# spike: no
# a strided load and a strided store that fail on a double-bit error early in a long walk while the
# subordinate port writes the TCM at a high rate on the neighbouring words. Each ends at its failing
# element within the report bound, and the subordinate's words are compared with what it wrote
#include "tb.inc"
  tb_start
  li s0, TCM + 0xE000
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  vid.v v8
  vse64.v v8, (s0)
  addi s1, s0, 512
  vse64.v v8, (s1)
  fence

  # load, element 9 bad
  li t5, TCM + 0xE000 + 72
  li t6, TB_CTRL
  sd t5, 0(t6)
  li t0, 128
  vsetvli x0, t0, e8, m2, ta, ma
  li s2, 8
  vlse8.v v8, (s0), s2
  tb_expect_fault 1, 5, 9, 10
  li t6, TB_CTRL + 0x10
  sd x0, 0(t6)

  # store of bytes, each a partial word, element 11 bad
  li t5, TCM + 0xE000 + 88
  li t6, TB_CTRL
  sd t5, 0(t6)
  li t0, 128
  vsetvli x0, t0, e8, m2, ta, ma
  vid.v v12
store:
  vsse8.v v12, (s0), s2
  tb_expect_fault 2, 7, 11, 20
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  vle64.v v16, (s0)
  tb_finish
  tb_handler
  .section .data
resume_table: .dword store, 0
  .section .tbcfg
  .ascii "tcm_fault_latency\n"
  .ascii "scratch 0x1000e400 0x80\n"
  .ascii "traffic_rate 0.5\n"
  .ascii "check 0x1000e000 0x400\n"
