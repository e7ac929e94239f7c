# classes: int,mem,idx,stride,axi
# spike: no
# vsoxei64 with every index 0 and vsse64 with stride 0, vl = 8, to one AXI address: the target sees eight
# writes, in element order, and keeps the last element
#include "tb.inc"
  .equ DEVICE, 0x80094000
  tb_start
  li s0, TCM
  vsetivli x0, 8, e64, m1, ta, mu
  vle64.v v8, (s0)
  vmv.v.i v16, 0
  li s1, DEVICE
  li s8, TB_CTRL

  ld s2, 0x60(s8)
  vsoxei64.v v8, (s1), v16
  fence
  ld s3, 0x60(s8)
  sub s3, s3, s2
  tb_expect s3, 8, 10
  ld t1, 0(s1)
  ld t2, 56(s0)
  tb_expect_reg t1, t2, 11

  vsetivli x0, 8, e64, m1, ta, mu
  vadd.vi v9, v8, 1
  ld s2, 0x60(s8)
  vsse64.v v9, (s1), zero
  fence
  ld s3, 0x60(s8)
  sub s3, s3, s2
  tb_expect s3, 8, 12
  ld t1, 0(s1)
  addi t2, t2, 1
  tb_expect_reg t1, t2, 13

  # the same with an ordered scatter at SEW 32, eight writes of four bytes
  vsetivli x0, 8, e32, m1, ta, mu
  vmv.v.i v16, 0
  ld s2, 0x60(s8)
  vsoxei32.v v8, (s1), v16
  fence
  ld s3, 0x60(s8)
  sub s3, s3, s2
  tb_expect s3, 8, 14
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tcm, "aw"
  .set n, 1
  .rept 8
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 11)
  .set n, n + 1
  .endr
