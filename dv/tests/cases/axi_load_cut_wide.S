# classes: int,mem,stride,axi,axierr
# spike: no
# The shapes of the strided cut that queue few words: a strided load at SEW 64 (vlse64.v, vl 64,
# stride 64) and a unit-stride load of 440 bytes (vle8.v, e8 m8), each with element 0 answered
# SLVERR, and the target answering every read 8, 20 and 30 cycles after its address. Each trap (cause 5,
# vstart 0, FLOG SOURCE 6) must be on the result channel within 16 cycles of the R beat of element 0,
# and WCL_FAULT must hold at least that figure
#include "tb.inc"

  .macro cut_round base, count, code
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  li s0, \base
  li t1, 64
  vlse64.v v8, (s0), t1
  tb_expect_fault \count, 5, 0, \code
  tb_expect_flog 0x651, 0, \base, (\code + 1)
  tb_wait_quarantine 1000, (\code + 2)
  li t0, 440
  vsetvli x0, t0, e8, m8, ta, ma
  li s0, \base + 0x1000
  vle8.v v16, (s0)
  tb_expect_fault (\count + 1), 5, 0, (\code + 3)
  tb_expect_flog 0x651, 0, \base + 0x1000, (\code + 4)
  tb_wait_quarantine 1000, (\code + 5)
  .endm

  tb_start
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
  .ascii "region 0x90000100 0x8 slverr\n"
  .ascii "region 0x90100100 0x8 slverr\n"
  .ascii "region 0x90200100 0x8 slverr\n"
  .ascii "region 0x90001100 0x1 slverr\n"
  .ascii "region 0x90101100 0x1 slverr\n"
  .ascii "region 0x90201100 0x1 slverr\n"
