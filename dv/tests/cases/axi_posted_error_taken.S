# classes: int,mem,axi,axierr
# spike: no
# a posted store's error response does not tear a later burst already taken: the first of four bursts
# fails while the third is offered. The third is sent whole with its data, the fourth is never sent,
# and FLOG_WRITTEN counts exactly the elements of the failing burst and of the two taken after it
#include "tb.inc"
  tb_start
  apb_write 0x004, 0x3
  li t0, 256
  vsetvli x0, t0, e16, m8, ta, ma
  vid.v v0
  vadd.vi v0, v0, 1
  li s0, TCM + 0x3000
  vse16.v v0, (s0)
  vle16.v v8, (s0)

  # the first burst answers SLVERR
  li s1, 0x90000000
  vse16.v v8, (s1)
  tb_expect_fault 1, 7, 0, 10
  fence
  apb_read s2, 0x030
  tb_check s2, 192, 12
  tb_expect_flog 0x671, 0, 0x90000000, 11

  # the third burst holds every element, the fourth none
  li s3, 0x90000100
  li s4, 129
  li s5, 0
1:
  lhu a0, 0(s3)
  tb_expect_reg a0, s4, 13
  addi s3, s3, 2
  addi s4, s4, 1
  addi s5, s5, 1
  li t5, 64
  bltu s5, t5, 1b
  li s3, 0x90000180
  li s5, 0
2:
  ld a0, 0(s3)
  tb_expect a0, 0, 14
  addi s3, s3, 8
  addi s5, s5, 1
  li t5, 16
  bltu s5, t5, 2b
  apb_write 0x004, 0x2
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "eager\n"
  .ascii "stalls 1 1\n"
  .ascii "latency 6 6\n"
  .ascii "region 0x90000000 0x80 slverr\n"
  .ascii "axi_window 0x90000000 0x1000 prefix\n"
  .ascii "aw 0x90000000 7 4\n"
  .ascii "aw 0x90000080 7 4\n"
  .ascii "aw 0x90000100 7 4\n"
