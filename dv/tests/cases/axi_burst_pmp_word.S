# classes: int,mem,axi,pmp
# a unit-stride AXI store whose fourth word is denied by a locked region in M mode: the words before it
# are one burst and the store faults at the first element of the denied word
#include "tb.inc"
  tb_start
  li t0, 0x800f8018 >> 2
  csrw pmpaddr0, t0
  li t0, 0x800f9000 >> 2
  csrw pmpaddr1, t0
  li t0, 0x888f
  csrw pmpcfg0, t0

  li t0, 512
  vsetvli x0, t0, e8, m8, ta, ma
  vid.v v16
  vadd.vi v16, v16, 1
  li s0, 0x800f8000
  vsetivli x0, 8, e32, m1, ta, ma
  vse32.v v16, (s0)
  tb_expect_fault 1, 7, 6, 1
  fence
  ld a0, 0x10(s0)
  tb_check a0, 0x1817161514131211, 2
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "axi_burst_beats 8\n"
  .ascii "axi_window 0x800f8000 0x1000\n"
  .ascii "aw 0x800f8000 1 4\n"
