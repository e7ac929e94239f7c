# classes: int,mem
# spike: no
# a store whose words a chained vse8.v follows in the bank queues, aborted by the watchdog at every
# budget from 30 to 109 cycles. The first store (vsse64.v, 64 full words in bank 0) outlasts the
# harness's own register dumps, which run under the same budget, while the vse8.v reads its first
# words in banks 1 and 2. Some aborts cut inside the first store, which traps (tval 0) and is
# resumed from its logged element; others land after its last word is held while the vse8.v's
# reads are in flight, and complete without an exception. Each abort counts once in ERRCNT[9], the
# vse8.v never traps, and both outcomes are reached
#include "tb.inc"

  .equ ERRCNT_WDOG, 0x064

  tb_start
  li s0, TCM
  li a1, 64
  vsetvli x0, a1, e64, m8, ta, mu
  vle64.v v8, (s0)
  vadd.vi v8, v8, 5
  li s0, TCM + 0x4000
  li s1, TCM + 0x600b
  li a3, 64
  li a2, 13
  vsetvli x0, a2, e8, m1, ta, mu
  vid.v v16
  li s7, 30
  li s5, 0
  li s6, 0

sweep:
  apb_write 0x020, 1
  apb_write 0x00c, 0x3f
  apb_read s3, ERRCNT_WDOG
  la t0, fault_count
  ld s4, 0(t0)
  li t6, TB_APB + 0x014
  sw s7, 0(t6)
  vsetvli x0, a1, e64, m8, ta, mu
  vsse64.v v8, (s0), a3
  vsetvli x0, a2, e8, m1, ta, mu
  vse8.v v16, (s1)
  apb_write 0x014, 4096

  la t0, fault_count
  ld t1, 0(t0)
  sub t1, t1, s4
  apb_read t2, ERRCNT_WDOG
  sub t2, t2, s3
  beqz t1, no_trap
  # the first store's abort: a watchdog store fault with tval 0, resumed from its element
  tb_expect t1, 1, 10
  tb_expect t2, 1, 11
  apb_read t3, 0x020
  tb_expect_bits t3, 0xff1, 0x971, 12
  apb_read t3, 0x028
  tb_expect t3, 0, 13
  apb_read t3, 0x024
  li t4, 64
  bgeu t3, t4, bad_elem
  vsetvli x0, a1, e64, m8, ta, mu
  csrw vstart, t3
  vsse64.v v8, (s0), a3
  addi s6, s6, 1
  j next
no_trap:
  li t3, 1
  bgtu t2, t3, bad_count
  add s5, s5, t2
next:
  addi s7, s7, 1
  li t3, 110
  bltu s7, t3, sweep

  beqz s5, no_clean
  beqz s6, no_cut
  tb_pass
bad_elem:
  tb_fail 14
bad_count:
  tb_fail 15
no_clean:
  tb_fail 16
no_cut:
  tb_fail 17
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "watchdog_tcm\n"
  .section .tcm, "aw"
  .set n, 1
  .rept 64
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 5)
  .set n, n + 1
  .endr
