# classes: int,mem,stride,axi,axierr
# spike: no
# a precise strided store of eight elements whose element 2 gets SLVERR; posted writes are switched
# on once element 0's address is taken, and the store stays precise: it traps at element 2 with
# elements 3 to 7 never sent, and FLOG_WRITTEN is 0
#include "tb.inc"
  tb_start
  apb_write 0x020, 1
  apb_write 0x004, 0x2
  vsetivli x0, 8, e64, m1, ta, ma
  vmv.v.i v1, 7
  li s5, 0x800D0000
  li t0, 64
  vsse64.v v1, (s5), t0
  tb_expect_fault 1, 7, 2, 10
  apb_read s1, 0x004
  tb_expect s1, 0x3, 11
  apb_read s1, 0x030
  tb_expect s1, 0, 12
  tb_expect_flog 0x671, 2, 0x800D0080, 13
  ld s1, 0(s5)
  tb_expect s1, 7, 14
  ld s1, 64(s5)
  tb_expect s1, 7, 15
  addi s5, s5, 192
  li s2, 5
1:
  ld s1, 0(s5)
  tb_expect s1, 0, 16
  addi s5, s5, 64
  addi s2, s2, -1
  bnez s2, 1b
  apb_write 0x004, 0x2
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "region 0x800D0080 0x8 slverr\n"
  .ascii "latency 40 40\n"
  .ascii "apb_on aw 0x800D0000 0x004 0x3\n"
