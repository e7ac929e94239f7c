# classes: int,mem
# a vector store behind a long chain is followed by a fence and scalar reads of the stored words through
# the subordinate port
#include "tb.inc"
  tb_start
  li s0, TCM
  li s1, TCM + 0x9000
  vsetvli a0, x0, e64, m8, ta, ma
  vle64.v v8, (s0)
  vadd.vv v16, v8, v8
  vsll.vi v16, v16, 3
  vse64.v v16, (s1)
  fence
  ld t2, 0(s1)
  ld t3, 504(s1)
  sd t3, 8(s1)
  vle64.v v24, (s1)
  addi t1, s1, 1024
  vse64.v v24, (t1)
  fence
  lw t2, 1024(s1)
  tb_pass
  tb_handler
  .section .tcm, "aw"
  .rept 512
  .dword 0x1111111122222222, 0x3333333344444444
  .endr
  .section .data
resume_table: .dword 0
