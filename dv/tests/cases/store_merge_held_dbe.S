# classes: int,mem,idx,ecc
# vsuxei8 and vsoxei8 with vl = 3 and indices {0, 64, 1}: elements 0 and 2 write word A, element 1 word B
# of the same bank, and B holds a double-bit error. The store faults at element 1 with element 2 not in
# memory, and the resume writes elements 1 and 2 once each
#include "tb.inc"
  tb_start
  li s0, TCM
  li a1, 64
  vsetvli x0, a1, e64, m8, ta, mu
  vle64.v v8, (s0)
  vsetivli x0, 1, e32, m1, ta, mu
  li t0, 0x014000
  vmv.s.x v16, t0

  # unordered
  li s1, TCM + 0x8000
  li s8, TB_CTRL
  li t1, TCM + 0x8040
  sd t1, 0(s8)
  vsetivli x0, 3, e8, m1, ta, mu
unordered:
  vsuxei8.v v8, (s1), v16
  tb_expect_fault 1, 7, 1, 10
  lbu a0, 0(s1)
  lbu a1, 0(s0)
  tb_expect_reg a0, a1, 11
  lbu a0, 1(s1)
  lbu a1, 2(s0)
  tb_expect_reg a0, a1, 12
  lbu a0, 64(s1)
  lbu a1, 1(s0)
  tb_expect_reg a0, a1, 13

  # ordered
  li s1, TCM + 0x8100
  li s8, TB_CTRL
  li t1, TCM + 0x8140
  sd t1, 0(s8)
  vsetivli x0, 3, e8, m1, ta, mu
ordered:
  vsoxei8.v v8, (s1), v16
  tb_expect_fault 2, 7, 1, 20
  lbu a0, 0(s1)
  lbu a1, 0(s0)
  tb_expect_reg a0, a1, 21
  lbu a0, 1(s1)
  lbu a1, 2(s0)
  tb_expect_reg a0, a1, 22
  lbu a0, 64(s1)
  lbu a1, 1(s0)
  tb_expect_reg a0, a1, 23

  tb_pass
  tb_handler
  .section .data
resume_table: .dword unordered, ordered, 0
  .section .tcm, "aw"
  .set n, 1
  .rept 64
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 9)
  .set n, n + 1
  .endr
