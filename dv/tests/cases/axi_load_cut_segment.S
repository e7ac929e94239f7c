# classes: int,mem,seg,stride,idx,axi,axierr
# spike: no
# Segment loads of 128 segments of four one-byte fields cut at field 0 of segment 0, whose read is
# answered SLVERR while the reads of later fields are queued: a strided segment load (vlsseg4e8.v,
# stride 8) and an indexed one (vluxseg4ei8.v, offsets eight times the segment number), with the target
# answering every read 8, 20 and 30 cycles after its address. Each trap (cause 5, vstart 0, FLOG SOURCE
# 6) must be on the result channel within 16 cycles of that R beat, and WCL_FAULT must hold at least
# that figure
#include "tb.inc"

  .macro cut_round base, count, code
  li t0, 128
  vsetvli x0, t0, e8, m2, ta, ma
  li s0, \base
  li t1, 8
  vlsseg4e8.v v8, (s0), t1
  tb_expect_fault \count, 5, 0, \code
  tb_expect_flog 0x651, 0, \base, (\code + 1)
  tb_wait_quarantine 1000, (\code + 2)
  li s0, \base + 0x1000
  vluxseg4ei8.v v8, (s0), v24
  tb_expect_fault (\count + 1), 5, 0, (\code + 3)
  tb_expect_flog 0x651, 0, \base + 0x1000, (\code + 4)
  tb_wait_quarantine 1000, (\code + 5)
  .endm

  tb_start
  li t0, 128
  vsetvli x0, t0, e8, m2, ta, ma
  vid.v v24
  vsll.vi v24, v24, 3
  cut_round 0x90000100, 1, 10
  cut_round 0x90100100, 3, 20
  cut_round 0x90200100, 5, 30
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "fault_detection\n"
  .ascii "eager\n"
  .ascii "stalls 1 1\n"
  .ascii "latency 8 8\n"
  .ascii "latency_range 0x90100000 0x2000 20 20\n"
  .ascii "latency_range 0x90200000 0x2000 30 30\n"
  .ascii "region 0x90000100 0x1 slverr\n"
  .ascii "region 0x90100100 0x1 slverr\n"
  .ascii "region 0x90200100 0x1 slverr\n"
  .ascii "region 0x90001100 0x1 slverr\n"
  .ascii "region 0x90101100 0x1 slverr\n"
  .ascii "region 0x90201100 0x1 slverr\n"
