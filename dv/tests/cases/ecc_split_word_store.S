# classes: int,mem,ecc
# vs1r.v from 28 bytes below a word with a double-bit error: the word is split between EG 0
# (bytes 0-3) and EG 1 (bytes 4-7), the store covers it whole, so it replaces the word without a fault
#include "tb.inc"
  tb_start
  li s0, TCM + 0x8040
  li t1, TB_CTRL
  sd s0, 0(t1)
  addi s1, s0, -28
  vsetivli x0, 16, e32, m1, ta, ma
  vmv.v.i v4, 5
store:
  vs1r.v v4, (s1)
  la t0, fault_count
  ld t1, 0(t0)
  tb_expect t1, 0, 10
  ld t2, 0(s0)
  li t3, 0x0000000500000005
  tb_expect_reg t2, t3, 11
  tb_pass
  tb_handler
  .section .tcm, "aw"
  .rept 2048
  .dword 0x5555aaaa5555aaaa
  .endr
  .section .data
resume_table: .dword 0
