# classes: int,mem,misalign,axi
# spike: no
# An address check fault behind an AXI load. A vle64.v of 64 bytes from AXI, answered 8, 20 and 30
# cycles after its address, is followed by a vle32.v at 0x1000_0002, which is misaligned, and by a
# vle32.v at 2^40, which is out of range. Each younger load is checked while the AXI load still waits
# for its data, so it becomes oldest only when the AXI load's result has been taken. Its trap (cause 4
# or 5, FLOG SOURCE 2 or 4) must be on the result channel within 16 cycles of that moment, and
# WCL_FAULT must hold at least those cycles
#include "tb.inc"

  .macro behind_round base, count, code
  vsetivli x0, 8, e64, m1, ta, ma
  li s0, \base
  li s1, TCM + 2
  vle64.v v1, (s0)
  vsetivli x0, 8, e32, m1, ta, ma
  vle32.v v2, (s1)
  tb_expect_fault \count, 4, 0, \code
  tb_expect_flog 0x241, 0, TCM + 2, (\code + 1)

  vsetivli x0, 8, e64, m1, ta, ma
  li s1, 1 << 40
  vle64.v v1, (s0)
  vsetivli x0, 8, e32, m1, ta, ma
  vle32.v v2, (s1)
  tb_expect_fault (\count + 1), 5, 0, (\code + 2)
  tb_expect_flog 0x451, 0, 0, (\code + 3)
  .endm

  tb_start
  behind_round 0x90000100, 1, 10
  behind_round 0x90100100, 3, 20
  behind_round 0x90200100, 5, 30
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "check_fault_from_oldest\n"
  .ascii "eager\n"
  .ascii "stalls 1 1\n"
  .ascii "latency 8 8\n"
  .ascii "latency_range 0x90100000 0x1000 20 20\n"
  .ascii "latency_range 0x90200000 0x1000 30 30\n"
