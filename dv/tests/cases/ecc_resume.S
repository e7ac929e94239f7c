# classes: int,mem,ecc
# a double-bit error faults the load at the element that reads the word, the handler clears the error
# and the load resumes from vstart; a single-bit error is corrected without a fault
#include "tb.inc"
  tb_start
  li s0, TCM + 0x6000
  li t0, TCM + 0x6028
  li t1, TB_CTRL
  sd t0, 0(t1)
  li t0, TCM + 0x6100
  sd t0, 8(t1)
  vsetivli x0, 16, e32, m1, ta, ma
load:
  vle32.v v4, (s0)
  addi t1, s0, 0x100
  vle64.v v5, (t1)
  li t0, TCM + 0x6200
  li t1, TB_CTRL
  sd t0, 0(t1)
  vsetivli x0, 8, e64, m1, ta, ma
  addi t2, s0, 0x200
skip:
  vle64.v v6, (t2)
  li t1, TB_CTRL + 0x10
  sd x0, 0(t1)
  tb_pass
  tb_handler
  .section .tcm, "aw"
  .rept 1024
  .dword 0x5555aaaa5555aaaa, 0x0f0f0f0ff0f0f0f0
  .endr
  .section .data
resume_table: .dword load, 0
