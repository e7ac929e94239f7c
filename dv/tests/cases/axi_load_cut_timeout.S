# classes: int,mem,stride,axi,axierr
# spike: no
# The strided load of 440 single bytes (vlse8.v, e8 m8, stride 8) whose element 0 reads a target that
# never answers, with AXI_TIMEOUT 200 and every other read answered 8, 20 and 30 cycles after its
# address. The trap (cause 5, vstart 0, FLOG SOURCE 8) must be on the result channel within 16 cycles
# of the read of element 0 reaching AXI_TIMEOUT, while the reads of later elements are queued, and
# WCL_FAULT must hold at least that figure
#include "tb.inc"

  .macro cut_round base, count, code
  li t0, 440
  vsetvli x0, t0, e8, m8, ta, ma
  li s0, \base
  li t1, 8
  vlse8.v v8, (s0), t1
  tb_expect_fault \count, 5, 0, \code
  tb_expect_flog 0x851, 0, \base, (\code + 1)
  tb_release \base
  tb_wait_quarantine 1000, (\code + 2)
  .endm

  tb_start
  apb_write 0x018, 200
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
  .ascii "region 0x90000100 0x1 hang\n"
  .ascii "region 0x90100100 0x1 hang\n"
  .ascii "region 0x90200100 0x1 hang\n"
