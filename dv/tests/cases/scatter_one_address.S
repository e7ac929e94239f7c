# classes: int,mem,idx,perm
# ordered and unordered scatters whose indices all hit one address, resumed after a fault at element 5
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
  li t0, 0x3fff8
  vmv.s.x v8, x0
  vsetivli x0, 16, e64, m2, tu, ma
  li t1, 5
  vmv.v.x v10, t1
  vmsleu.vv v0, v4, v10
  vmerge.vxm v8, v8, t0, v0
  vsoxei64.v v4, (s1), v8
  vsetivli x0, 8, e32, m1, ta, ma
  vid.v v2
  vsll.vi v2, v2, 3
  vluxei32.v v3, (s1), v2
  vloxei32.v v3, (s1), v2
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
