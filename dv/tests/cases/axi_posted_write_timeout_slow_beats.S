# classes: int,mem,axi,axierr
# spike: no
# Posted vse64.v stores of four 8-beat bursts with AXI_TIMEOUT 60 and AWREADY high, whose first burst is
# never answered and whose beats the target takes one every 40 cycles, then one every 55, from the first
# address handshake on. Each beat of the first burst restarts its count and the beats of the later bursts
# do not, so each store traps at element 0 (SOURCE 8) within 16 cycles of the first burst's last beat plus
# AXI_TIMEOUT and never before it
#include "tb.inc"

  .macro slow_round base, count, code
  li s0, \base
  vse64.v v8, (s0)
  tb_expect_fault \count, 7, 0, \code
  apb_read a0, 0x020
  tb_check a0, 0x871, (\code + 1)
  apb_read a0, 0x024
  tb_check a0, 0, (\code + 2)
  apb_read a0, 0x028
  tb_check a0, \base, (\code + 3)
  tb_axi_bursts a1, \base, 4
  slli a1, a1, 4
  apb_read a0, 0x030
  tb_expect_reg a0, a1, (\code + 4)
  apb_write 0x020, 1
  tb_release \base
  tb_wait_quarantine 8000, (\code + 5)
  .endm

  tb_start
  apb_write 0x018, 60
  apb_write 0x004, 3
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  la s1, source
  vle64.v v8, (s1)
  slow_round 0x80500000, 1, 10
  slow_round 0x80600000, 2, 20
  apb_write 0x004, 2
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tcm, "aw"
  .align 6
source:
  .set element, 0
  .rept 64
  .dword 0x5a00000000000100 + element
  .set element, element + 1
  .endr
  .section .tbcfg
  .ascii "fault_detection\n"
  .ascii "eager\n"
  .ascii "stalls 1 1\n"
  .ascii "latency 8 8\n"
  .ascii "region 0x80500000 0x80 hang\n"
  .ascii "wready_duty aw 0x80500000 40\n"
  .ascii "region 0x80600000 0x80 hang\n"
  .ascii "wready_duty aw 0x80600000 55\n"
