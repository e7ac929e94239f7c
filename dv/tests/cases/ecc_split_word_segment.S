# classes: int,mem,ecc
# vsseg3e32.v from 32 bytes below a word with a double-bit error: segment 2 writes its low half
# (field 2) and segment 3 its high half (field 0), so the store covers the word and replaces it
#include "tb.inc"
  tb_start
  li s0, TCM + 0x8040
  li t1, TB_CTRL
  sd s0, 0(t1)
  addi s1, s0, -32
  vsetivli x0, 4, e32, m1, ta, ma
  vmv.v.i v4, 1
  vmv.v.i v5, 2
  vmv.v.i v6, 3
store:
  vsseg3e32.v v4, (s1)
  la t0, fault_count
  ld t1, 0(t0)
  tb_expect t1, 0, 10
  ld t2, 0(s0)
  li t3, 0x0000000100000003
  tb_expect_reg t2, t3, 11
  tb_pass
  tb_handler
  .section .tcm, "aw"
  .rept 2048
  .dword 0x5555aaaa5555aaaa
  .endr
  .section .data
resume_table: .dword 0
