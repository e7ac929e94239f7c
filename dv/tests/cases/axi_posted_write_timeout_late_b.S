# classes: int,mem,axi,axierr
# spike: no
# Posted vse64.v stores of four 8-beat bursts with AXI_TIMEOUT 60 and AWREADY high, whose first burst is
# answered inside the timeout and whose second burst is never answered, while the beats of the later
# bursts move one in forty cycles. The second burst's count starts at the later of the first one's
# response and its own last beat. First the response comes 50 cycles after the first burst's last beat,
# later than the second burst's beats. Then it comes after 20 cycles and the second burst's beats move
# one in forty cycles, each one restarting its count. Each store traps at element 16 (SOURCE 8) within 16
# cycles of that deadline and never before it
#include "tb.inc"

  .macro late_round base, count, code
  li s0, \base
  vse64.v v8, (s0)
  tb_expect_fault \count, 7, 16, \code
  apb_read a0, 0x020
  tb_check a0, 0x871, (\code + 1)
  apb_read a0, 0x024
  tb_check a0, 16, (\code + 2)
  apb_read a0, 0x028
  tb_check a0, (\base + 0x80), (\code + 3)
  tb_axi_bursts a1, (\base + 0x80), 3
  slli a1, a1, 4
  apb_read a0, 0x030
  tb_expect_reg a0, a1, (\code + 4)
  ld a0, 120(s0)
  tb_check a0, 0x5a0000000000010f, (\code + 5)
  apb_write 0x020, 1
  tb_release (\base + 0x80)
  tb_wait_quarantine 4000, (\code + 6)
  .endm

  tb_start
  apb_write 0x018, 60
  apb_write 0x004, 3
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  la s1, source
  vle64.v v8, (s1)
  late_round 0x80300000, 1, 10
  late_round 0x80400000, 2, 20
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
  .ascii "latency_range 0x80300000 0x80 50 50\n"
  .ascii "region 0x80300080 0x80 hang\n"
  .ascii "wready_duty wlast 0x80300080 40\n"
  .ascii "latency_range 0x80400000 0x80 20 20\n"
  .ascii "region 0x80400080 0x80 hang\n"
  .ascii "wready_duty wlast 0x80400000 40\n"
