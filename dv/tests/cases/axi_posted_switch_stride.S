# classes: int,mem,stride,axi
# spike: no
# a posted strided store of eight elements to a target that answers 40 cycles after each write;
# posted writes are switched off once three writes are in flight, and the store goes on posted and
# completes with every element written
#include "tb.inc"
  tb_start
  apb_write 0x004, 0x3
  vsetivli x0, 8, e64, m1, ta, ma
  vid.v v1
  vadd.vi v1, v1, 1
  li s5, 0x800C0000
  li t0, 64
  vsse64.v v1, (s5), t0
  fence
  la t6, fault_count
  ld s1, 0(t6)
  tb_expect s1, 0, 10
  apb_read s1, 0x004
  tb_expect s1, 0x2, 11
  li s2, 1
1:
  ld s1, 0(s5)
  tb_expect_reg s1, s2, 12
  addi s5, s5, 64
  addi s2, s2, 1
  li t5, 9
  bltu s2, t5, 1b
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "latency 40 40\n"
  .ascii "outstanding 0 4\n"
  .ascii "apb_on writes 3 0x004 0x2\n"
