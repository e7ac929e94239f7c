# classes: int,mem,ecc
# vsse8.v stride 1 of 8 elements, two beats of four, covers the word at TCM+0x8900, which holds a
# double-bit error: the word is replaced whole and the store completes without a fault
#include "tb.inc"
  tb_start
  li s0, TCM + 0x8900
  li t1, TB_CTRL
  sd s0, 0(t1)
  li s1, TCM + 0x8900
  li t0, 8
  vsetvli x0, t0, e8, m1, tu, mu
  vmv.v.i v16, 5
  vmv.v.i v17, 6
  li a4, 1
store:
  vsse8.v v16, (s1), a4
  la t0, fault_count
  ld t1, 0(t0)
  tb_expect t1, 0, 10
  tb_pass
  tb_handler
  .section .tcm, "aw"
  .rept 4096
  .dword 0x5555aaaa5555aaaa
  .endr
  .section .data
resume_table: .dword 0
