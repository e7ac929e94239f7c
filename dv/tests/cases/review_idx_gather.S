# classes: int,mem,idx,ecc
# an indexed load over its own index register faults at element 5 and resumes there with the
# indices it has not yet overwritten
#include "tb.inc"

.macro inject addr
  csrr a0, vl
  li s8, \addr
  li s9, TB_CTRL
  sd s8, 0(s9)
.endm

  tb_start
  li s0, TCM + 0x6000

  # vluxei64 v8, (s0), v8 with the fault at element 5
  la s9, offsets
  vsetivli x0, 16, e64, m2, tu, mu
  vle64.v v8, (s9)
  inject TCM + 0x6000 + 0x128
gather:
  vluxei64.v v8, (s0), v8
  vadd.vi v10, v8, 1

  tb_pass
  tb_handler
  .section .data
resume_table: .dword gather, 0
  .align 6
offsets:
  .dword 0x40, 0x18, 0x300, 0x0, 0x88, 0x128, 0x10, 0x8
  .dword 0x200, 0x1f8, 0x60, 0x68, 0x70, 0x400, 0x7f8, 0x20
  .section .tcm, "aw"
  .space 0x6000
  .set n, 1
  .rept 512
  .dword (n * 0x0123456789abcdef) ^ (n << 3)
  .set n, n + 1
  .endr
