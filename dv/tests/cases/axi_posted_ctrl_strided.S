# classes: int,mem,axi,axierr
# CTRL.POSTED_WRITES is taken by a store when its first AXI write is offered and kept to its end. A posted
# strided store of 8 elements keeps its writes in flight when the harness clears the bit with three of them
# in flight, without and with an error at element 5; with the error, elements 6 and 7 count in FLOG_WRITTEN
# when their writes were sent, and the failing single transfer does not
#include "tb.inc"
  tb_start
  li s0, TCM + 0x4000
  apb_write 0x004, 3
  li t0, 8
  vsetvli x0, t0, e64, m1, ta, ma
  vle64.v v8, (s0)

  # posted strided store of 8 elements, CTRL cleared with three writes in flight
  li t0, 8
  vsetvli x0, t0, e64, m1, ta, ma
  li s4, 0x800e0000
  li s5, 64
  vsse64.v v8, (s4), s5
  fence
  apb_read a0, 0x004
  tb_expect a0, 2, 30
  ld a0, 0x1c0(s4)
  ld a1, 0x38(s0)
  tb_expect_reg a0, a1, 31

  # the same with element 5 failing: elements 6 and 7 count as written when their writes were sent
  apb_write 0x004, 3
  li s6, 0x800e1000
  vsse64.v v8, (s6), s5
  tb_expect_fault 1, 7, 5, 40
  apb_read a0, 0x020
  tb_expect a0, 0x671, 41
  apb_read a0, 0x024
  tb_expect a0, 5, 42
  apb_read a0, 0x028
  tb_expect a0, 0x800e1140, 43
  tb_axi_count a1, 0x800e1180, 0x70
  tb_axi_count a2, 0x800e11c0, 0x70
  add a1, a1, a2
  apb_read a0, 0x030
  bne a0, a1, 2f
  j 3f
2:
  tb_check a0, 0x7fffffff, 44
3:
  fence
  apb_write 0x004, 2
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tcm, "aw"
  .space 0x4000
  .set n, 1
  .rept 64
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 9)
  .set n, n + 1
  .endr
  .section .tbcfg
  .ascii "stalls 1 1\n"
  .ascii "axi_fault_latency\n"
  .ascii "latency 40 40\n"
  .ascii "region 0x800e1140 0x8 slverr\n"
  .ascii "apb_on writes 3 0x004 2\n"
  .ascii "apb_on writes 3 0x004 2\n"
  .ascii "outstanding 0 4\n"
