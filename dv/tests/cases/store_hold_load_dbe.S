# classes: int,mem,ecc
# spike: no
# a vsse8.v of 24 partial words in bank 1 follows a vsse64.v of 64 full words in bank 0, and a
# vle8.v reads the word of one element of it, which holds a double-bit error. The first store is
# aborted by the watchdog at budgets from 63 to 75 cycles, with the error under element
# budget - 59 to budget - 57. An abort that lands while the vsse8.v's release is paused lets the
# load into bank 1's queue between the failing word and the next one. The vsse8.v must then
# trap at that element on the double-bit error itself, with no abort of its own: no round
# counts more than the first store's abort in ERRCNT[9], and a round in which the first store
# completes logs the error (FLOG source 5, tval the word's address). Both outcomes of the abort
# are reached
#include "tb.inc"

  .equ ERRCNT_WDOG, 0x064

  tb_start
  li s0, TCM
  li a1, 64
  vsetvli x0, a1, e64, m8, ta, mu
  vle64.v v8, (s0)
  vadd.vi v8, v8, 5
  li s0, TCM + 0x4000
  li s1, TCM + 0x6008
  li a3, 64
  li a2, 24
  vsetvli x0, a2, e8, m1, ta, mu
  vid.v v16
  li s7, 63
  li s8, 57
  li s5, 0
  li s6, 0

sweep:
  sub s11, s7, s8
  apb_write 0x020, 1
  apb_write 0x00c, 0x3f
  apb_read s3, ERRCNT_WDOG
  la t0, fault_count
  ld s4, 0(t0)
  li t0, TB_CTRL + 0x10
  sd x0, 0(t0)
  slli s9, s11, 6
  add s9, s9, s1
  li t0, TB_CTRL
  sd s9, 0(t0)
  li t6, TB_APB + 0x014
  sw s7, 0(t6)
  vsetvli x0, a1, e64, m8, ta, mu
  vsse64.v v8, (s0), a3
  vsetvli x0, a2, e8, m1, ta, mu
  vsse8.v v16, (s1), a3
  vsetivli x0, 4, e8, m1, ta, mu
  vle8.v v24, (s9)
  apb_write 0x014, 4096

  # at most one abort, the first store's
  apb_read t2, ERRCNT_WDOG
  sub t2, t2, s3
  li t3, 1
  bgtu t2, t3, bad_count

  # the load traps last at its element 0, the vsse8.v before it at the failing element
  la t0, fault_count
  ld t1, 0(t0)
  sub t1, t1, s4
  ld t4, 0(t0)
  andi t4, t4, 63
  slli t4, t4, 4
  la t3, fault_log
  add t3, t3, t4
  ld t4, 0(t3)
  tb_expect t4, 5, 11
  ld t4, 8(t3)
  tb_expect t4, 0, 12
  ld t4, 0(t0)
  addi t4, t4, -1
  andi t4, t4, 63
  slli t4, t4, 4
  la t3, fault_log
  add t3, t3, t4
  ld t4, 0(t3)
  tb_expect t4, 7, 13
  ld t4, 8(t3)
  tb_expect_reg t4, s11, 14
  li t3, 3
  beq t1, t3, cut
  tb_expect t1, 2, 15

  # the first store completed: the log holds the vsse8.v's double-bit error
  apb_read t3, 0x020
  tb_expect_bits t3, 0xff1, 0x571, 16
  apb_read t3, 0x024
  tb_expect_reg t3, s11, 17
  apb_read t3, 0x028
  li t4, 0xffffffff
  and t4, s9, t4
  tb_expect_reg t3, t4, 18
  add s5, s5, t2
  j next

cut:
  # the first store's abort cut inside it: a watchdog fault with an element of its own
  ld t4, 0(t0)
  addi t4, t4, -2
  andi t4, t4, 63
  slli t4, t4, 4
  la t3, fault_log
  add t3, t3, t4
  ld t4, 0(t3)
  tb_expect t4, 7, 19
  ld t4, 8(t3)
  li t3, 64
  bgeu t4, t3, bad_elem
  tb_expect t2, 1, 23
  addi s6, s6, 1

next:
  addi s8, s8, 1
  li t3, 60
  bltu s8, t3, sweep
  li s8, 57
  addi s7, s7, 1
  li t3, 76
  bltu s7, t3, sweep

  beqz s5, no_clean
  beqz s6, no_cut
  tb_pass
bad_count:
  tb_fail 10
bad_elem:
  tb_fail 20
no_clean:
  tb_fail 21
no_cut:
  tb_fail 22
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
