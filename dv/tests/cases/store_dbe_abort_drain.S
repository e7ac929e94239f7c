# classes: int,mem,ecc
# spike: no
# a vsse8.v of 24 partial words in bank 1 with a double-bit error under element 16, run under
# watchdog budgets from 40 to 69 cycles. The abort lands before the failed word faults, while
# the words behind it are still being dropped by its cut, or after the store has ended. Each
# round traps once, at element 16 or below, with at most one abort counted, and in some round
# an abort is counted for a store that ends at element 16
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

sweep:
  apb_read s3, ERRCNT_WDOG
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

  # one trap, a store access fault at or below the failing element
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
  ld t4, 8(t3)
  li t3, 16
  bgtu t4, t3, bad_elem
  apb_read t2, ERRCNT_WDOG
  sub t2, t2, s3
  li t3, 1
  bgtu t2, t3, bad_count
  li t3, 16
  bne t4, t3, next
  add s5, s5, t2

next:
  addi s7, s7, 1
  li t3, 70
  bltu s7, t3, sweep

  li t0, TB_CTRL + 0x10
  sd x0, 0(t0)
  beqz s5, no_race
  tb_pass
bad_elem:
  tb_fail 12
bad_count:
  tb_fail 13
no_race:
  tb_fail 14
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "watchdog_tcm\n"
