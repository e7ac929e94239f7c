# classes: int,mem,stride,axi,axierr
# spike: no
# a strided load refused in quarantine issues no later read: a unit-stride load whose first beat fails
# leaves three bursts abandoned, answered 90 cycles after their address, so the quarantine ends early
# in the walk of a strided load of 472 single reads. None of them may reach the bus, and the fault
# (SOURCE 10) is reported within 16 cycles of the refusal
#include "tb.inc"
  tb_start
  li t0, 472
  vsetvli x0, t0, e8, m8, ta, ma

  # first beat SLVERR, three bursts left open
  li s0, 0x90005020
  vle8.v v16, (s0)
  tb_expect_fault 1, 5, 0, 10

  # refused at element 0
  li s2, 0x90006000
  li t1, 8
  vlse8.v v24, (s2), t1
  tb_expect_fault 2, 5, 0, 20
  tb_wait_quarantine 1000, 22

  # the port serves new accesses once the quarantine has ended
  li s3, 0x90009000
  li t1, 8
  vlse8.v v24, (s3), t1
  tb_expect_fault 2, 5, 0, 30
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "axi_fault_latency\n"
  .ascii "eager\n"
  .ascii "core fault_dump 0\n"
  .ascii "stalls 1 1\n"
  .ascii "latency 30 30\n"
  .ascii "region 0x90005020 0x10 slverr\n"
  .ascii "latency_range 0x900050a0 0x160 90 90\n"
  .ascii "axi_window 0x90006000 0x1000\n"
