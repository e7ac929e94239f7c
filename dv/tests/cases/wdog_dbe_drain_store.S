# classes: int,mem,ecc
# spike: no
# A vsse8.v of 24 partial words in bank 1 with a double-bit error under element 16, run under
# watchdog budgets from 40 to 69 cycles, so that the abort lands before the failed word faults,
# while the words behind it are being dropped by its cut, or after the store has ended. Each
# round traps once with cause 7, and the report and the counters agree: either a watchdog abort
# at or below element 16 (source 9, tval 0, ERRCNT[9] counts one and IRQ_STATUS.WATCHDOG is
# set), or the double-bit error at element 16 (source 5, tval the element's address, no abort
# counted or flagged). Both kinds must be seen
#include "tb.inc"

  .equ ERRCNT_WDOG, 0x064

  tb_start
  li s1, TCM + 0x6008
  li s9, TCM + 0x6408
  li a3, 64
  li a2, 24
  vsetvli x0, a2, e8, m1, ta, mu
  vid.v v16
  li s7, 40
  li s5, 0
  li s6, 0

sweep:
  apb_write 0x020, 1
  apb_write 0x00C, 1
  apb_write ERRCNT_WDOG, 0
  la t0, fault_count
  ld s4, 0(t0)
  li t0, TB_CTRL + 0x10
  sd x0, 0(t0)
  li t0, TB_CTRL
  sd s9, 0(t0)
  li t6, TB_APB + 0x014
  sw s7, 0(t6)
  vsse8.v v16, (s1), a3
  apb_write 0x014, 4096

  # one trap, a store access fault
  la t0, fault_count
  ld t1, 0(t0)
  sub t1, t1, s4
  tb_expect t1, 1, 10
  ld t4, 0(t0)
  andi t4, t4, 63
  slli t4, t4, 4
  la t3, fault_log
  add t3, t3, t4
  ld t4, 0(t3)
  tb_expect t4, 7, 11
  ld a4, 8(t3)
  li t3, 16
  bgtu a4, t3, bad_elem

  apb_read t2, ERRCNT_WDOG
  apb_read a5, 0x00C
  andi a5, a5, 1
  apb_read t4, 0x020
  li t3, 0x971
  beq t4, t3, abort

  # the double-bit error's own report
  tb_expect t4, 0x571, 12
  tb_expect a4, 16, 13
  li a6, 0
  tb_expect_flog_regs 0x571, a4, s9, a6, 20
  tb_expect t2, 0, 14
  tb_expect a5, 0, 15
  addi s6, s6, 1
  j next

abort:
  li a6, 0
  li s8, 24
  sub s8, s8, a4
  tb_expect_flog_regs 0x971, a4, a6, s8, 30
  tb_expect t2, 1, 16
  tb_expect a5, 1, 17
  addi s5, s5, 1

next:
  addi s7, s7, 1
  li t3, 70
  bltu s7, t3, sweep

  li t0, TB_CTRL + 0x10
  sd x0, 0(t0)
  apb_write 0x00C, 1
  beqz s5, no_abort
  beqz s6, no_error
  tb_pass
bad_elem:
  tb_fail 18
no_abort:
  tb_fail 19
no_error:
  tb_fail 24
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "watchdog_tcm\n"
