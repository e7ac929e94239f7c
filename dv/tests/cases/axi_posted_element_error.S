# classes: int,mem,stride,idx,seg,axi,axierr
# Posted strided, indexed and segment stores of single writes whose element 5 answers SLVERR while later
# writes are in flight. The store faults at element 5 with its address, every later write that was sent is
# performed with its element, none is sent twice, and FLOG_WRITTEN counts the later writes that were sent,
# fields for the segment store, and not the failing single transfer, which counts only on a timeout
#include "tb.inc"

# a1 = AW handshakes at \base + \step * k for \count addresses from the first one
  .macro sent_after base, step, count
  li a1, 0
  li s6, \base
  li s7, \count
1:
  li t6, TB_CTRL + 0x40
  sd s6, 0(t6)
  li t6, TB_CTRL + 0x70
  ld a0, 0(t6)
  li t3, 1
  bleu a0, t3, 2f
  tb_check a0, 1, 90
2:
  add a1, a1, a0
  addi s6, s6, \step
  addi s7, s7, -1
  bnez s7, 1b
  .endm

  .macro expect_posted_fault count, addr, base, step, later, code
  tb_expect_fault \count, 7, 5, \code
  apb_read a0, 0x020
  tb_check a0, 0x671, (\code + 1)
  apb_read a0, 0x024
  tb_check a0, 5, (\code + 2)
  apb_read a0, 0x028
  tb_check a0, \addr, (\code + 3)
  sent_after \base, \step, \later
  apb_read a0, 0x030
  beq a0, a1, .Lwritten\@
  tb_check a0, 0x7fffffff, (\code + 4)
.Lwritten\@:
  apb_write 0x020, 1
  .endm

  tb_start
  apb_write 0x004, 3
  li s10, 8
  vsetvli x0, s10, e64, m1, ta, ma
  vid.v v8
  vadd.vi v8, v8, 1
  vsll.vi v12, v8, 6
  vadd.vi v9, v8, 9

  # strided, stride 64
  li s0, 0x800f0000
  li s1, 64
  vsse64.v v8, (s0), s1
  expect_posted_fault 1, 0x800f0140, 0x800f0180, 64, 2, 10

  # indexed, offsets 64 (k + 1)
  li s2, 0x800f1000
  vsuxei64.v v8, (s2), v12
  expect_posted_fault 2, 0x800f1180, 0x800f11c0, 64, 2, 20

  # two-field segments; field 0 of segment 5 fails, and its field 1 is the first later write
  li s3, 0x800f2000
  vsseg2e64.v v8, (s3)
  expect_posted_fault 3, 0x800f2050, 0x800f2058, 8, 5, 30
  fence
  apb_write 0x004, 2
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "stalls 1 1\n"
  .ascii "latency 20 20\n"
  .ascii "axi_fault_latency\n"
  .ascii "region 0x800f0140 0x8 slverr\n"
  .ascii "region 0x800f1180 0x8 slverr\n"
  .ascii "region 0x800f2050 0x8 slverr\n"
