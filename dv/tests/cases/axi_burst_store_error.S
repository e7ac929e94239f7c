# classes: int,mem,axi,axierr
# a 512-byte store whose second 8-beat burst answers SLVERR on its fourth beat: writes are precise, so the
# first burst is performed and the store faults at the first element of the failing burst, whose elements
# are counted as possibly written; the store resumed from vstart at a good copy completes
#include "tb.inc"
  tb_start
  li t0, 512
  vsetvli x0, t0, e8, m8, ta, ma
  vid.v v16
  vadd.vi v16, v16, 1

  li s0, 0x800c0000
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  vse64.v v16, (s0)
  tb_expect_fault 1, 7, 16, 1
  apb_read s1, 0x020
  tb_expect s1, 0x671, 2
  apb_read s1, 0x024
  tb_expect s1, 16, 3
  apb_read s1, 0x030
  tb_check s1, 16, 4
  apb_write 0x020, 1
  ld a0, 0x78(s0)
  tb_check a0, 0x807f7e7d7c7b7a79, 5

  # resumed from the logged element at a good copy
  li s1, 0x800c1000
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  li t1, 16
  csrw vstart, t1
  vse64.v v16, (s1)
  fence
  ld a0, 0x80(s1)
  tb_check a0, 0x8887868584838281, 6
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "axi_burst_beats 8\n"
  .ascii "region 0x800c00b0 0x10 slverr\n"
  .ascii "axi_window 0x800c0000 0x2000\n"
  .ascii "aw 0x800c0000 7 4\n"
  .ascii "aw 0x800c0080 7 4\n"
  .ascii "aw 0x800c1080 7 4\n"
  .ascii "aw 0x800c1100 7 4\n"
  .ascii "aw 0x800c1180 7 4\n"
