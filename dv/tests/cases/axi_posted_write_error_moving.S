# classes: int,mem,axi,axierr
# spike: no
# Posted vse64.v stores of four 8-beat bursts with AXI_TIMEOUT 60 and AWREADY high, whose first burst is
# answered SLVERR 50 cycles after its last beat, then 55 cycles after it, while the beats of the later
# bursts move one in forty cycles. The error comes inside the timeout, so each store reports it (cause 7,
# element 0, SOURCE 6) and no timeout: AXI_ERROR is set and AXI_TIMEOUT is not, ERRCNT[6] counts the
# response and ERRCNT[8] stays at zero. FLOG_WRITTEN covers the bursts whose addresses were taken
#include "tb.inc"

  .macro error_round base, count, code
  li s0, \base
  vse64.v v8, (s0)
  tb_expect_fault \count, 7, 0, \code
  apb_read a0, 0x020
  tb_check a0, 0x671, (\code + 1)
  apb_read a0, 0x024
  tb_check a0, 0, (\code + 2)
  apb_read a0, 0x028
  tb_check a0, \base, (\code + 3)
  tb_axi_bursts a1, \base, 4
  slli a1, a1, 4
  apb_read a0, 0x030
  tb_expect_reg a0, a1, (\code + 4)
  apb_read a0, 0x00C
  tb_check_bits a0, 0x12, 0x10, (\code + 5)
  apb_read a0, 0x058
  tb_check a0, \count, (\code + 6)
  apb_read a0, 0x060
  tb_check a0, 0, (\code + 7)
  apb_write 0x020, 1
  apb_write 0x00C, 0x3f
  tb_wait_quarantine 4000, (\code + 8)
  .endm

  tb_start
  apb_write 0x018, 60
  apb_write 0x004, 3
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  la s1, source
  vle64.v v8, (s1)
  error_round 0x80A00000, 1, 10
  error_round 0x80B00000, 2, 20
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
  .ascii "region 0x80A00000 0x80 slverr\n"
  .ascii "latency_range 0x80A00000 0x80 50 50\n"
  .ascii "wready_duty wlast 0x80A00000 40\n"
  .ascii "region 0x80B00000 0x80 slverr\n"
  .ascii "latency_range 0x80B00000 0x80 55 55\n"
  .ascii "wready_duty wlast 0x80B00000 40\n"
