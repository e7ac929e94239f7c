# classes: int,mem,axi,axierr
# spike: no
# an access refused in quarantine issues no later transaction. A unit-stride load whose first beat fails
# leaves three bursts abandoned, answered 60 cycles after their address, so the quarantine ends while
# the next access still walks: a unit-stride load of four bursts, and a posted unit-stride store of
# four bursts. Neither may reach the bus after its first transaction was refused, each fault
# (SOURCE 10) is reported within 16 cycles of the refusal, and the store counts nothing in FLOG_WRITTEN
#include "tb.inc"
  tb_start
  li t0, 472
  vsetvli x0, t0, e8, m8, ta, ma

  # first beat SLVERR, three bursts left open
  li s0, 0x90002020
  vle8.v v16, (s0)
  tb_expect_fault 1, 5, 0, 10

  # refused at element 0 while the abandoned bursts are out
  li s1, 0x90003000
  vle8.v v24, (s1)
  tb_expect_fault 2, 5, 0, 20
  tb_wait_quarantine 1000, 22

  # the same with a posted store behind it
  apb_write 0x020, 1
  apb_write 0x004, 0x3
  li s0, 0x90008020
  vle8.v v16, (s0)
  tb_expect_fault 3, 5, 0, 30
  li s4, 0x90007000
  vse8.v v16, (s4)
  tb_expect_fault 4, 7, 0, 31
  apb_read s5, 0x030
  tb_check s5, 0, 32
  apb_write 0x004, 0x2
  tb_wait_quarantine 1000, 33

  # the port serves new accesses once the quarantine has ended
  li s3, 0x90004000
  vle8.v v8, (s3)
  tb_expect_fault 4, 7, 0, 40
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
  .ascii "region 0x90002020 0x10 slverr\n"
  .ascii "latency_range 0x900020a0 0x160 60 60\n"
  .ascii "region 0x90008020 0x10 slverr\n"
  .ascii "latency_range 0x900080a0 0x160 60 60\n"
  .ascii "axi_window 0x90003000 0x1000\n"
  .ascii "axi_window 0x90007000 0x1000\n"
