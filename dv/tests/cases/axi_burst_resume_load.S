# classes: int,mem,axi,axierr
# spike: no
# a unit-stride AXI load that fails on one beat traps at the first element of that beat, and the load
# resumed from that vstart at a good copy starts a new run at the word of vstart: a whole word when
# vstart's bytes reach both halves, a 4-byte read of the upper half when they do not
#include "tb.inc"
  tb_start
  li t0, 128
  vsetvli x0, t0, e16, m4, ta, ma
  vid.v v8
  li s1, 0x801b1000
  vse16.v v8, (s1)
  li s2, 0x801b2000
  vse16.v v8, (s2)
  fence

  # beat 0x50 to 0x5f fails: elements 0 to 39 are written, the trap is at element 40
  li s0, 0x801b0000
  vmv.v.i v12, 0
  vle16.v v12, (s0)
  tb_expect_fault 1, 5, 40, 10
  apb_read s3, 0x024
  tb_check s3, 40, 11
  apb_read s3, 0x028
  tb_check s3, 0x801b0050, 12
  apb_write 0x020, 1

  # resumed at element 40 of a good copy, then at element 43 of another
  li t0, 40
  csrw vstart, t0
  vle16.v v12, (s1)
  li t0, 43
  csrw vstart, t0
  vle16.v v16, (s2)
  li t0, 127
  vslidedown.vx v20, v12, t0
  vmv.x.s a0, v20
  tb_check a0, 127, 13
  li t0, 39
  vslidedown.vx v20, v12, t0
  vmv.x.s a0, v20
  tb_check a0, 0, 14
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "region 0x801b0050 0x10 slverr\n"
  .ascii "axi_window 0x801b0000 0x1000 prefix\n"
  .ascii "ar 0x801b0000 7 4\n"
  .ascii "ar 0x801b0080 7 4\n"
  .ascii "axi_window 0x801b1000 0x1000\n"
  .ascii "aw 0x801b1000 7 4\n"
  .ascii "aw 0x801b1080 7 4\n"
  .ascii "ar 0x801b1050 7 4\n"
  .ascii "ar 0x801b10d0 2 4\n"
  .ascii "axi_window 0x801b2000 0x1000\n"
  .ascii "aw 0x801b2000 7 4\n"
  .ascii "aw 0x801b2080 7 4\n"
  .ascii "ar 0x801b2054 0 2\n"
  .ascii "ar 0x801b2058 7 4\n"
  .ascii "ar 0x801b20d0 2 4\n"
