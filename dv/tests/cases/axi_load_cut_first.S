# classes: int,mem,fof,axi,axierr
# spike: no
# A fault-only-first load of 440 bytes (vle8ff.v, e8 m8) at an AXI address whose first beat, holding
# element 0, is answered SLVERR while its later bursts are out, with the target answering every read 8,
# 20 and 30 cycles after its address. The load traps (cause 5, vstart 0, FLOG SOURCE 6) with vl left at
# 440, within 16 cycles of that R beat, and WCL_FAULT must hold at least that figure
#include "tb.inc"

  .macro cut_round base, count, code
  li t0, 440
  vsetvli x0, t0, e8, m8, ta, ma
  li s0, \base
  vle8ff.v v8, (s0)
  tb_expect_fault \count, 5, 0, \code
  csrr a0, vl
  tb_expect a0, 440, (\code + 1)
  tb_expect_flog 0x651, 0, \base, (\code + 2)
  tb_wait_quarantine 1000, (\code + 3)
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
  .ascii "region 0x90000100 0x1 slverr\n"
  .ascii "region 0x90100100 0x1 slverr\n"
  .ascii "region 0x90200100 0x1 slverr\n"
