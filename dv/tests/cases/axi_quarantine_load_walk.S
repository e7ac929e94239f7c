# classes: int,mem,axi,axierr
# A 472-byte load whose first beat answers SLVERR abandons its other three bursts, and the port stays in
# quarantine until they are answered. The access after it (a unit-stride load, a precise and a posted
# unit-stride store, a strided load and store, an indexed load and a segment load) is refused at its first AXI element and sends no transaction
# afterwards, also when the quarantine ends during its walk. The abandoned bursts answer 65 cycles after
# their address in the first pass, so that the quarantine ends soon after the refusal, and 100 cycles in
# the second
#include "tb.inc"

  .macro quarantine_round maker, count, code
  li s10, 472
  vsetvli x0, s10, e8, m8, ta, ma

  # unit-stride load
  vle8.v v8, (\maker)
  vle8.v v24, (s1)
  tb_expect_fault (\count + 2), 5, 0, \code
  tb_wait_quarantine 100, (\code + 1)

  # unit-stride store, precise and posted
  vle8.v v8, (\maker)
  vse8.v v16, (s2)
  tb_expect_fault (\count + 4), 7, 0, (\code + 2)
  tb_wait_quarantine 100, (\code + 3)
  apb_write 0x004, 3
  vle8.v v8, (\maker)
  vse8.v v16, (s2)
  tb_expect_fault (\count + 6), 7, 0, (\code + 4)
  tb_wait_quarantine 100, (\code + 5)
  apb_write 0x004, 2

  # strided load and store
  li s11, 64
  vle8.v v8, (\maker)
  vsetvli x0, s11, e8, m4, ta, ma
  vlse8.v v24, (s3), s4
  tb_expect_fault (\count + 8), 5, 0, (\code + 6)
  tb_wait_quarantine 100, (\code + 7)
  vsetvli x0, s10, e8, m8, ta, ma
  vle8.v v8, (\maker)
  vsetvli x0, s11, e8, m4, ta, ma
  vsse8.v v16, (s3), s4
  tb_expect_fault (\count + 10), 7, 0, (\code + 8)
  tb_wait_quarantine 100, (\code + 9)

  # indexed and segment loads
  vsetvli x0, s10, e8, m8, ta, ma
  vle8.v v8, (\maker)
  vsetvli x0, s11, e8, m4, ta, ma
  vluxei8.v v24, (s3), v4
  tb_expect_fault (\count + 12), 5, 0, (\code + 10)
  tb_wait_quarantine 100, (\code + 11)
  vsetvli x0, s10, e8, m8, ta, ma
  vle8.v v8, (\maker)
  vsetvli x0, s11, e8, m1, ta, ma
  vlseg4e8.v v24, (s1)
  tb_expect_fault (\count + 14), 5, 0, (\code + 12)
  tb_wait_quarantine 100, (\code + 13)
  .endm

  tb_start
  li s10, 472
  vsetvli x0, s10, e8, m8, ta, ma
  vid.v v16
  li s0, 0x90002020
  li s5, 0x90008020
  li s1, 0x90003000
  li s2, 0x90004000
  li s3, 0x90005000
  li s4, 64

  # indices 0, 64, 128, ... for 64 elements of EEW 8, wrapping in 0x1000
  li s11, 64
  vsetvli x0, s11, e8, m4, ta, ma
  vid.v v4
  vsll.vi v4, v4, 6

  quarantine_round s0, 0, 10
  apb_read a0, 0x020
  tb_expect a0, 0x651, 30
  apb_write 0x020, 1
  quarantine_round s5, 14, 40

  # nothing sent to the refused ranges
  tb_axi_count a0, 0x90003000, 0x68
  tb_expect a0, 0, 31
  tb_axi_count a0, 0x90004000, 0x70
  tb_expect a0, 0, 32
  tb_axi_count a0, 0x90005000, 0x68
  tb_expect a0, 0, 33
  tb_axi_count a0, 0x90005000, 0x70
  tb_expect a0, 0, 34
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "eager\n"
  .ascii "core fault_dump 0\n"
  .ascii "latency 30 30\n"
  .ascii "stalls 1 1\n"
  .ascii "axi_fault_latency\n"
  .ascii "region 0x90002020 0x10 slverr\n"
  .ascii "region 0x90008020 0x10 slverr\n"
  .ascii "latency_range 0x900020a0 0x160 65 65\n"
  .ascii "latency_range 0x900080a0 0x160 100 100\n"
  .ascii "axi_window 0x90003000 0x3000\n"
