# classes: int,mem,idx,perm
# ordered and unordered scatters whose indices all hit one address, and one whose element 5 alone lies at
# 2^40 and faults there after elements 0 to 4 are written
#include "tb.inc"
  tb_start
  li s1, TCM + 0x8000
  vsetivli x0, 16, e64, m2, ta, ma
  vid.v v4
  vmv.v.i v8, 0
  vsoxei64.v v4, (s1), v8
  vsuxei64.v v4, (s1), v8
  addi t1, s1, 8
  vsoxei64.v v4, (t1), v8
  li t0, 1 << 40
  vsetivli x0, 16, e64, m2, tu, ma
  vmseq.vi v0, v4, 5
  vmerge.vxm v8, v8, t0, v0
  vsoxei64.v v4, (s1), v8
  tb_expect_fault 1, 7, 5, 10
  vsetivli x0, 8, e32, m1, ta, ma
  vid.v v2
  vsll.vi v2, v2, 3
  vluxei32.v v3, (s1), v2
  vloxei32.v v3, (s1), v2
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
