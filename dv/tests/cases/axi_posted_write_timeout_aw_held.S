# classes: int,mem,axi,axierr
# spike: no
# Posted vse64.v stores of four 8-beat bursts with AXI_TIMEOUT 60, where the target holds AWREADY low for
# the second burst while the first waits for its response. First, the first burst is never answered: the
# second burst's AWVALID must not restart its count, so the store traps at element 0 (SOURCE 8) within 16
# cycles of the first burst's last beat plus AXI_TIMEOUT. Then the first burst is answered 45 cycles after
# its last beat and the second never: the second burst's count starts no earlier than its own address
# handshake, which follows the first one's response, and its last beat, while the beats of the two later
# bursts move one in forty cycles. The store traps at element 16, within 16 cycles of that deadline and
# never before it. A beat offered before a timeout is held until the target takes it, so only that one
# beat of the held burst may carry strobes
#include "tb.inc"
  tb_start
  apb_write 0x018, 60
  apb_write 0x004, 3
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  la s1, source
  vle64.v v8, (s1)

  # first burst never answered, second address held
  li s0, 0x80100000
  vse64.v v8, (s0)
  tb_expect_fault 1, 7, 0, 10
  apb_read a0, 0x020
  tb_check a0, 0x871, 11
  apb_read a0, 0x024
  tb_check a0, 0, 12
  apb_read a0, 0x028
  tb_check a0, 0x80100000, 13
  apb_read a0, 0x030
  li a1, 16
  bltu a0, a1, 1f
  li a1, 32
  bleu a0, a1, 2f
1:
  tb_fail 14
2:
  apb_write 0x020, 1
  tb_release 0x80100000
  tb_wait_quarantine 4000, 15
  tb_axi_count a0, 0x80100080, 0x80
  li a1, 1
  bleu a0, a1, 3f
  tb_fail 16
3:
  tb_axi_count a0, 0x80100100, 0x70
  tb_check a0, 0, 17

  # first burst answered late, second address held until then and never answered
  li s0, 0x80200000
  vse64.v v8, (s0)
  tb_expect_fault 2, 7, 16, 20
  apb_read a0, 0x020
  tb_check a0, 0x871, 21
  apb_read a0, 0x024
  tb_check a0, 16, 22
  apb_read a0, 0x028
  tb_check a0, 0x80200080, 23
  tb_axi_bursts a1, 0x80200080, 3
  slli a1, a1, 4
  apb_read a0, 0x030
  tb_expect_reg a0, a1, 24
  ld a0, 120(s0)
  tb_check a0, 0x5a0000000000010f, 25
  apb_write 0x020, 1
  tb_release 0x80200080
  tb_wait_quarantine 4000, 26

  apb_read a0, 0x060
  tb_check a0, 2, 27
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
  .ascii "region 0x80100000 0x80 hang\n"
  .ascii "awready_hold 0x80100080 0x80\n"
  .ascii "latency_range 0x80200000 0x80 45 45\n"
  .ascii "awready_hold 0x80200080 0x80\n"
  .ascii "region 0x80200080 0x80 hang\n"
  .ascii "wready_duty wlast 0x80200080 40\n"
