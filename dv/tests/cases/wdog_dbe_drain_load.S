# classes: int,mem,ecc
# spike: no
# A vlse64.v of 64 elements with stride 64, all in one bank, whose element 40 reads a
# double-bit error, run under watchdog budgets from 32 to 79 cycles, so that the abort also
# lands while the read of element 40 is out and the error comes back during the drain. Each
# round traps once with cause 5, and the report and the counters agree: either a watchdog abort
# at or below element 40 (source 9, tval 0, ERRCNT[9] counts one and IRQ_STATUS.WATCHDOG is
# set), or the double-bit error at element 40 (source 5, tval the word's address, no abort
# counted or flagged). Both kinds must be seen. Budgets below 32 abort the harness's own
# register dump at the trap
#include "tb.inc"

  .equ ERRCNT_WDOG, 0x064

  tb_start
  li s1, TCM
  li s9, TCM + 40 * 64
  li a3, 64
  li a2, 64
  li s7, 32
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
  vsetvli x0, a2, e64, m8, ta, mu
  li t6, TB_APB + 0x014
  sw s7, 0(t6)
  vlse64.v v8, (s1), a3
  apb_write 0x014, 4096

  # one trap, a load access fault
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
  tb_expect t4, 5, 11
  ld a4, 8(t3)
  li t3, 40
  bgtu a4, t3, bad_elem

  apb_read t2, ERRCNT_WDOG
  apb_read a5, 0x00C
  andi a5, a5, 1
  apb_read t4, 0x020
  li t3, 0x951
  beq t4, t3, abort

  # the double-bit error's own report
  tb_expect t4, 0x551, 12
  tb_expect a4, 40, 13
  li a6, 0
  tb_expect_flog_regs 0x551, a4, s9, a6, 20
  tb_expect t2, 0, 14
  tb_expect a5, 0, 15
  addi s6, s6, 1
  j next

abort:
  li a6, 0
  li s8, 64
  sub s8, s8, a4
  tb_expect_flog_regs 0x951, a4, a6, s8, 30
  tb_expect t2, 1, 16
  tb_expect a5, 1, 17
  addi s5, s5, 1

next:
  addi s7, s7, 1
  li t3, 80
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
  .section .tcm, "aw"
  .set n, 1
  .rept 64
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 11)
  .set n, n + 1
  .endr
