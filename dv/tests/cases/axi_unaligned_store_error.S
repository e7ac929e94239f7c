# classes: int,mem,axi,axierr
# a unit-stride store whose groups do not start on a word, with SLVERR on a shared word of its second
# burst: writes are precise, so the first burst is performed and the store faults at the first element
# of the failing burst, whose elements (both copies of its shared words) are counted as possibly written;
# the store resumed from vstart at a good copy starts a new run there
#include "tb.inc"
  tb_start
  li t0, 512
  vsetvli x0, t0, e8, m8, ta, ma
  vid.v v16
  vadd.vi v16, v16, 1

  li s0, 0x800e000c
  li t0, 64
  vsetvli x0, t0, e32, m8, ta, ma
  vse32.v v16, (s0)
  tb_expect_fault 1, 7, 29, 1
  apb_read s1, 0x020
  tb_expect s1, 0x671, 2
  apb_read s1, 0x024
  tb_expect s1, 29, 3
  apb_read s1, 0x028
  tb_check s1, 0x800e0080, 4
  apb_read s1, 0x030
  tb_check s1, 32, 5
  apb_write 0x020, 1
  li s1, 0x800e0068
  ld a0, 0(s1)
  tb_check a0, 0x64636261605f5e5d, 6

  # resumed from the logged element at a good copy
  li s1, 0x800e100c
  li t0, 64
  vsetvli x0, t0, e32, m8, ta, ma
  li t1, 29
  csrw vstart, t1
  vse32.v v16, (s1)
  fence
  li s1, 0x800e10c8
  ld a0, 0(s1)
  tb_check a0, 0xc4c3c2c1c0bfbebd, 7
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "axi_burst_beats 8\n"
  .ascii "region 0x800e00c0 0x10 slverr\n"
  .ascii "axi_window 0x800e0000 0x2000\n"
  .ascii "aw 0x800e0008 7 4\n"
  .ascii "aw 0x800e0080 7 4\n"
  .ascii "aw 0x800e1080 7 4\n"
  .ascii "aw 0x800e1100 0 4\n"
