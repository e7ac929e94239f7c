# classes: int,mem,axi,axierr
# CTRL.POSTED_WRITES is taken by a store when its first AXI write is offered and kept to its end, so a write
# of CTRL while the store runs acts on later stores only. A posted store of one failing AXI burst followed by
# TCM words 0 to 15 leaves the TCM untouched when the harness clears CTRL once the burst's AW has been taken
#include "tb.inc"
  tb_start
  apb_write 0x004, 3
  li t0, 32
  vsetvli x0, t0, e64, m4, ta, ma
  li s0, TCM + 0x4000
  vle64.v v8, (s0)

  # posted, one failing AXI burst then TCM words 0 to 15, CTRL cleared once its AW is taken
  li s1, TCM - 128
  vse64.v v8, (s1)
  tb_expect_fault 1, 7, 0, 10
  apb_read a0, 0x004
  tb_expect a0, 2, 11
  apb_read a0, 0x020
  tb_expect a0, 0x671, 12
  apb_read a0, 0x024
  tb_expect a0, 0, 13
  apb_read a0, 0x028
  tb_expect a0, 0x0fffff80, 14
  apb_read a0, 0x030
  tb_check a0, 16, 15
  apb_write 0x020, 1
  li s2, TCM
  li t1, 16
1:
  ld a0, 0(s2)
  tb_check a0, 0, 16
  addi s2, s2, 8
  addi t1, t1, -1
  bnez t1, 1b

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
  .ascii "latency 60 60\n"
  .ascii "region 0x0fffff80 0x80 slverr\n"
  .ascii "apb_on aw 0x0fffff80 0x004 2\n"
