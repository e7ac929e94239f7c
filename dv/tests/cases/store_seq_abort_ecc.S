# classes: int,mem,ecc
# spike: no
# the sweep of store_seq_abort.S with a double-bit error under the chained vse8.v's first word,
# in bank 1. The vse8.v traps there in every round (access fault at element 0, tval its address),
# also when the first store's abort lands while that word's read is in flight and the abort
# completes without an exception; a first store cut inside its own words traps first with tval 0.
# Each abort counts once in ERRCNT[9], and both outcomes of the abort are reached. The fault log
# is read after every round: it holds the first trap of the round with its own source, element,
# tval and a written count no larger than the elements from that element on, also when the
# vse8.v's error was found before the abort's result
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
  li t0, TB_CTRL + 0x10
  sd x0, 0(t0)
  li t0, TB_CTRL
  li t1, TCM + 0x6008
  sd t1, 0(t0)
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
  # the last trap is the vse8.v's, at element 0
  beqz t1, bad_trap
  la t3, fault_log
  ld t4, 0(t0)
  andi t4, t4, 63
  slli t4, t4, 4
  add t3, t3, t4
  ld t4, 0(t3)
  tb_expect t4, 7, 10
  ld t4, 8(t3)
  tb_expect t4, 0, 11
  li t3, 2
  beq t1, t3, cut
  tb_expect t1, 1, 12
  li t3, 1
  bgtu t2, t3, bad_count
  add s5, s5, t2
  # the log holds the vse8.v's double-bit error
  li a4, 0
  li a5, TCM + 0x600b
  li a6, 13
  tb_expect_flog_regs 0x571, a4, a5, a6, 20
  j redo
cut:
  # the first store's abort came first: a watchdog fault, resumed from its element
  tb_expect t2, 1, 13
  la t0, fault_count
  ld t4, 0(t0)
  addi t4, t4, -1
  andi t4, t4, 63
  slli t4, t4, 4
  la t3, fault_log
  add t3, t3, t4
  ld t4, 0(t3)
  tb_expect t4, 7, 14
  ld a4, 8(t3)
  li t4, 64
  bgeu a4, t4, bad_elem
  # the log holds the abort, not the vse8.v's error behind it
  li a5, 0
  sub a6, t4, a4
  tb_expect_flog_regs 0x971, a4, a5, a6, 30
  vsetvli x0, a1, e64, m8, ta, mu
  csrw vstart, a4
  vsse64.v v8, (s0), a3
  addi s6, s6, 1
redo:
  # the error cleared, the vse8.v is done again
  li t0, TB_CTRL + 0x10
  sd x0, 0(t0)
  vsetvli x0, a2, e8, m1, ta, mu
  vse8.v v16, (s1)
next:
  addi s7, s7, 1
  li t3, 110
  bltu s7, t3, sweep

  beqz s5, no_clean
  beqz s6, no_cut
  tb_pass
bad_trap:
  tb_fail 15
bad_elem:
  tb_fail 18
bad_count:
  tb_fail 19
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
