# classes: int,mem,axi,axierr
# CTRL.POSTED_WRITES is taken by a store when its first AXI write is offered and kept to its end. A precise
# store of four bursts stays precise when the harness sets the bit once its first AW has been taken: one
# write in flight, and the bursts behind its failing second one are never sent
#include "tb.inc"
  tb_start
  li s0, TCM + 0x4000

  # precise, four bursts with the second failing, CTRL set once the first AW is taken
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  vle64.v v8, (s0)
  li s3, 0x800d0000
  vse64.v v8, (s3)
  tb_expect_fault 1, 7, 16, 20
  apb_read a0, 0x004
  tb_expect a0, 3, 21
  apb_read a0, 0x030
  tb_check a0, 16, 22
  apb_write 0x020, 1
  tb_axi_count a0, 0x800d0100, 0x70
  tb_expect a0, 0, 23
  tb_axi_count a0, 0x800d0180, 0x70
  tb_expect a0, 0, 24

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
  .ascii "region 0x800d0080 0x80 slverr\n"
  .ascii "apb_on aw 0x800d0000 0x004 3\n"
  .ascii "max_writes 1\n"
