# classes: int,mem,axi,axierr
# spike: no
# A posted vse64.v of 64 elements at 0x8000_0000 (four bursts, AWLEN 7) with AXI_TIMEOUT 60, AWREADY
# always high and a target that never answers the first burst, so in order none of the others. WREADY is
# high until the first burst's last beat and then high one cycle in forty, so the later bursts move one
# beat at a time. Their handshakes must not restart the first burst's count: the store traps (cause 7,
# vstart 0, tval 0x8000_0000, SOURCE 8) at most AXI_TIMEOUT cycles after the first burst's last beat plus
# 16, and never before that deadline. FLOG_WRITTEN covers the bursts whose addresses were taken
#include "tb.inc"
  tb_start

  # the store's target holds the program's first 512 bytes, so the code run after it lies above them
  j program
  .balign 512
program:
  apb_write 0x018, 60
  apb_write 0x004, 3
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  la s1, source
  vle64.v v8, (s1)
  li s0, 0x80000000
  vse64.v v8, (s0)
  tb_expect_fault 1, 7, 0, 10

  # fault log and timeout status
  apb_read a0, 0x020
  tb_check a0, 0x871, 11
  apb_read a0, 0x024
  tb_check a0, 0, 12
  apb_read a0, 0x028
  tb_check a0, 0x80000000, 13
  apb_read a0, 0x02C
  tb_check a0, 0, 14
  tb_axi_bursts a1, 0x80000000, 4
  slli a1, a1, 4
  apb_read a0, 0x030
  tb_expect_reg a0, a1, 15
  apb_read a0, 0x00C
  tb_check_bits a0, 0x12, 0x2, 16
  apb_read a0, 0x060
  tb_check a0, 1, 17
  apb_read a0, 0x058
  tb_check a0, 0, 18

  # the target answers, the owed beats go out and the quarantine ends
  apb_write 0x020, 1
  apb_write 0x00C, 0x3f
  tb_release 0x80000000
  tb_wait_quarantine 4000, 20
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
  .ascii "region 0x80000000 0x80 hang\n"
  .ascii "wready_duty wlast 0x80000000 40\n"
