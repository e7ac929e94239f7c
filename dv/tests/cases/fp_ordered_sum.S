# classes: int,mem,fp,perm
# an ordered FP sum over NaN and -0.0 operands under each rounding mode
#include "tb.inc"
  tb_start
  la s0, values
  vsetivli x0, 8, e64, m1, ta, ma
  vle64.v v1, (s0)
  addi t1, s0, 64
  vle64.v v2, (t1)
  vmv.v.i v3, 0
  vfredosum.vs v4, v1, v3
  vfredosum.vs v5, v2, v3
  vfredusum.vs v6, v2, v3
  fsrmi 2
  vfredosum.vs v7, v2, v3
  fsrmi 0
  vsetivli x0, 16, e32, m1, ta, ma
  vfredosum.vs v8, v1, v3
  vfmv.f.s fa0, v5
  frflags a0
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .align 6
values:
  .dword 0x8000000000000000, 0x8000000000000000, 0x7ff8000000000000, 0x3ff0000000000000
  .dword 0x7ff0000000000001, 0x0000000000000001, 0x8000000000000000, 0xbff0000000000000
  .dword 0x8000000000000000, 0x8000000000000000, 0x8000000000000000, 0x8000000000000000
  .dword 0x0010000000000000, 0x8010000000000000, 0x7fefffffffffffff, 0x7fefffffffffffff
