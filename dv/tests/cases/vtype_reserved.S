# classes: int,mem,vtype,illegal,vstart,fixed
# vl = 0 and vstart >= vl complete without touching an element, a nonzero vstart on arithmetic, then
# reserved vtype values set vill: arithmetic traps while whole-register moves, loads and stores work
#include "tb.inc"
  tb_start
  li s0, TCM
  li s1, TCM + 0x8000
  vsetivli x0, 8, e32, m1, ta, ma
  vle32.v v1, (s0)
  addi t1, s0, 64
  vl2re32.v v4, (t1)
  vsetivli x0, 0, e8, m1, tu, mu
  vadd.vi v4, v4, 1
  addi t1, s1, 128
  vse8.v v4, (t1)
  vsetivli x0, 4, e16, m1, tu, mu
  csrwi vstart, 3
  addi t1, s1, 192
  vse16.v v4, (t1)
  csrr a3, vstart
  li t0, 600
  csrw vstart, t0
  vs8r.v v0, (s1)
  csrwi vxrm, 3
  csrwi vxsat, 1
  csrr a4, vcsr
  csrwi vstart, 6
  vadd.vi v5, v4, 1
  csrwi vstart, 2
  vadd.vi v5, v4, 1
  addi t1, s1, 256
  vse16.v v5, (t1)
  .word 0xfc000057
  .word 0x8e0003d7
  li t0, 8
  li t1, 0x24
  vsetvl a0, t0, t1
  csrr a1, vtype
  csrr a2, vl
  vadd.vv v2, v1, v1
  li t1, 1 << 63
  vsetvl a0, t0, t1
  vsetvli x0, x0, e8, m1, ta, ma
  vs1r.v v1, (s1)
  vmv1r.v v3, v1
  vs1r.v v3, (s1)
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
