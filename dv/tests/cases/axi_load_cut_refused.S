# classes: int,mem,stride,axi,axierr
# spike: no
# The strided load of 440 single bytes (vlse8.v, e8 m8, stride 8) refused at element 0 in quarantine.
# A unit-stride load whose first beat is answered SLVERR leaves its three later bursts open, answered
# 120 cycles after their address, and the strided load follows while the port is in quarantine. Its
# trap (cause 5, vstart 0, FLOG SOURCE 10) must be on the result channel within 16 cycles of the
# refusal, and WCL_FAULT must hold at least that figure. The first beat is answered 8, 20 and 30 cycles
# after its address in turn
#include "tb.inc"

  .macro cut_round maker, base, count, code
  li t0, 440
  vsetvli x0, t0, e8, m8, ta, ma
  li s0, \maker
  vle8.v v16, (s0)
  tb_expect_fault \count, 5, 0, \code
  apb_write 0x020, 1
  li s1, \base
  li t1, 8
  vlse8.v v8, (s1), t1
  tb_expect_fault (\count + 1), 5, 0, (\code + 1)
  tb_expect_flog 0xA51, 0, \base, (\code + 2)
  tb_wait_quarantine 1000, (\code + 3)
  .endm

  tb_start
  cut_round 0x90005020, 0x90000100, 1, 10
  cut_round 0x90105020, 0x90100100, 3, 20
  cut_round 0x90205020, 0x90200100, 5, 30
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "fault_detection\n"
  .ascii "eager\n"
  .ascii "core fault_dump 0\n"
  .ascii "stalls 1 1\n"
  .ascii "latency 8 8\n"
  .ascii "latency_range 0x900050a0 0x160 120 120\n"
  .ascii "latency_range 0x901050a0 0x160 120 120\n"
  .ascii "latency_range 0x902050a0 0x160 120 120\n"
  .ascii "latency_range 0x90100000 0x1000 20 20\n"
  .ascii "latency_range 0x90200000 0x1000 30 30\n"
  .ascii "latency_range 0x90105000 0x1000 20 20\n"
  .ascii "latency_range 0x90205000 0x1000 30 30\n"
  .ascii "region 0x90005020 0x10 slverr\n"
  .ascii "region 0x90105020 0x10 slverr\n"
  .ascii "region 0x90205020 0x10 slverr\n"
  .ascii "axi_window 0x90000000 0x1000\n"
  .ascii "axi_window 0x90100000 0x1000\n"
  .ascii "axi_window 0x90200000 0x1000\n"
