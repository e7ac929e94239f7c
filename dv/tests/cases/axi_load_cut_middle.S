# classes: int,mem,stride,axi,axierr
# spike: no
# The strided load of 440 single bytes (vlse8.v, e8 m8, stride 8) whose element 100 answers SLVERR,
# with the target answering every read 8, 20 and 30 cycles after its address. Elements 0 to 99 are
# written and the load traps (cause 5, vstart 100, FLOG SOURCE 6) within 16 cycles of the R beat of
# element 100, the last beat every earlier element needs, and WCL_FAULT must hold at least that figure
#include "tb.inc"

  .macro cut_round base, count, code
  li t0, 440
  vsetvli x0, t0, e8, m8, ta, ma
  li s0, \base
  li t1, 8
  vlse8.v v8, (s0), t1
  tb_expect_fault \count, 5, 100, \code
  tb_expect_flog 0x651, 100, \base + 800, (\code + 1)
  tb_wait_quarantine 1000, (\code + 2)
  .endm

  tb_start
  cut_round 0x90000100, 1, 10
  cut_round 0x90100100, 2, 20
  cut_round 0x90200100, 3, 30
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "fault_detection\n"
  .ascii "eager\n"
  .ascii "stalls 1 1\n"
  .ascii "latency 8 8\n"
  .ascii "latency_range 0x90100000 0x1000 20 20\n"
  .ascii "latency_range 0x90200000 0x1000 30 30\n"
  .ascii "region 0x90000420 0x1 slverr\n"
  .ascii "region 0x90100420 0x1 slverr\n"
  .ascii "region 0x90200420 0x1 slverr\n"
