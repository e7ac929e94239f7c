# classes: int,mem,mul,fixed
# standalone: no
# runs after a reset under traffic; its first vector instruction, offered in the first cycle after
# reset, is an add that must trap because reset leaves vill set
#include "tb.inc"
  tb_start
  vadd.vv v1, v2, v3
  csrr a0, vtype
  csrr a1, vl
  csrr a2, vxrm
  csrr a3, vstart
  vsetivli x0, 16, e32, m1, tu, mu
  la s8, area
  vle32.v v1, (s8)
  vdiv.vv v2, v1, v1
  vse32.v v2, (s8)
  vle32.v v3, (s8)
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tcm, "aw"
area:
  .rept 64
  .dword 0x0000000700000003
  .endr
  .section .tbcfg
  .ascii "check 0x1001c000 0x1000\n"
