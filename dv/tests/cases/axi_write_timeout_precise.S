# classes: int,mem,stride,axi,axierr
# spike: no
# Write timeouts with POSTED_WRITES clear and AXI_TIMEOUT 60, where one write is in flight at a time and a
# target never answers. A vse64.v of four 8-beat bursts whose first burst hangs traps at element 0, first
# with every beat taken at once and then with one beat taken every 40 cycles, each beat restarting the
# count. A vsse64.v whose element 2 hangs traps at element 2, its count starting at the later of its own
# handshakes and the response of element 1. Each trap (SOURCE 8) comes within 16 cycles of its deadline
# and never before it, and no later transaction of the store is sent
#include "tb.inc"

  .macro burst_round base, count, code
  li s0, \base
  vse64.v v8, (s0)
  tb_expect_fault \count, 7, 0, \code
  apb_read a0, 0x020
  tb_check a0, 0x871, (\code + 1)
  apb_read a0, 0x024
  tb_check a0, 0, (\code + 2)
  apb_read a0, 0x028
  tb_check a0, \base, (\code + 3)
  apb_read a0, 0x030
  tb_check a0, 16, (\code + 4)
  apb_write 0x020, 1
  tb_release \base
  tb_wait_quarantine 4000, (\code + 5)
  tb_axi_bursts a1, (\base + 0x80), 3
  tb_check a1, 0, (\code + 6)
  .endm

  tb_start
  apb_write 0x018, 60
  apb_write 0x004, 2
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  la s1, source
  vle64.v v8, (s1)
  burst_round 0x80700000, 1, 10
  burst_round 0x80800000, 2, 20

  # strided, element 2 hangs
  li t0, 8
  vsetvli x0, t0, e64, m1, ta, ma
  li s0, 0x80900000
  li s2, 0x1000
  vsse64.v v8, (s0), s2
  tb_expect_fault 3, 7, 2, 30
  apb_read a0, 0x020
  tb_check a0, 0x871, 31
  apb_read a0, 0x024
  tb_check a0, 2, 32
  apb_read a0, 0x028
  tb_check a0, 0x80902000, 33
  apb_read a0, 0x030
  tb_check a0, 1, 34
  add a1, s0, s2
  ld a0, 0(a1)
  tb_check a0, 0x5a00000000000101, 35
  apb_write 0x020, 1
  tb_release 0x80902000
  tb_wait_quarantine 4000, 36
  tb_axi_count a0, 0x80903000, 0x70
  tb_check a0, 0, 37
  apb_read a0, 0x060
  tb_check a0, 3, 38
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
  .ascii "max_writes 1\n"
  .ascii "region 0x80700000 0x80 hang\n"
  .ascii "region 0x80800000 0x80 hang\n"
  .ascii "wready_duty aw 0x80800000 40\n"
  .ascii "latency_range 0x80901000 0x8 40 40\n"
  .ascii "region 0x80902000 0x1000 hang\n"
