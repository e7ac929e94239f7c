# classes: int,mem,axi,axierr,ecc
# spike: no
# Older and younger faults around AXI. First a strided store of 64 elements into one bank, aborted
# by the watchdog, with a younger vle64.v from AXI behind it whose element 0 is answered with
# SLVERR. The load's reads wait for the store, so the budget sweep gives the abort first or a store
# that completes and a load that traps alone. The fault log holds source 9, the abort's element,
# tval 0 and at most the elements from there on written, or source 6, element 0, the element's
# address and nothing written. Then a younger TCM load whose element 0 reads a double-bit error, so
# its report comes at once, behind three older AXI faults: a load whose element 2 is answered with
# SLVERR, a vse64.v whose first beat is answered with SLVERR and a load whose target never answers.
# The log holds the older fault every time, with source 6, 6 and 8
#include "tb.inc"

  tb_start
  li s0, TCM
  li a1, 64
  vsetvli x0, a1, e64, m8, ta, mu
  vle64.v v8, (s0)
  vadd.vi v8, v8, 3
  li s0, TCM + 0x8000
  li s1, 0x80090010
  li a3, 64
  li a2, 8
  li s7, 30
  li s5, 0
  li s6, 0

sweep:
  apb_write 0x020, 1
  la t0, fault_count
  ld s4, 0(t0)
  li t6, TB_APB + 0x014
  sw s7, 0(t6)
  vsetvli x0, a1, e64, m8, ta, mu
  vsse64.v v8, (s0), a3
  vsetvli x0, a2, e64, m1, ta, mu
  vle64.v v16, (s1)
  apb_write 0x014, 4096

  # the first trap of the round
  la t0, fault_count
  ld t1, 0(t0)
  sub t1, t1, s4
  beqz t1, bad_trap
  addi t4, s4, 1
  andi t4, t4, 63
  slli t4, t4, 4
  la t3, fault_log
  add t3, t3, t4
  ld t4, 0(t3)
  ld a4, 8(t3)
  li t3, 5
  beq t4, t3, load_first

  # the abort, then the load done again after the skip
  tb_expect t4, 7, 10
  tb_expect t1, 2, 11
  li t4, 64
  bgeu a4, t4, bad_elem
  li a5, 0
  sub a6, t4, a4
  tb_expect_flog_regs 0x971, a4, a5, a6, 20
  la t0, fault_count
  ld t4, 0(t0)
  andi t4, t4, 63
  slli t4, t4, 4
  la t3, fault_log
  add t3, t3, t4
  ld t4, 0(t3)
  tb_expect t4, 5, 12
  ld t4, 8(t3)
  tb_expect t4, 0, 13
  vsetvli x0, a1, e64, m8, ta, mu
  csrw vstart, a4
  vsse64.v v8, (s0), a3
  addi s5, s5, 1
  j next

load_first:
  tb_expect t1, 1, 14
  tb_expect a4, 0, 15
  li a5, 0x80090010
  li a6, 0
  tb_expect_flog_regs 0x651, a4, a5, a6, 30
  addi s6, s6, 1

next:
  addi s7, s7, 4
  li t3, 150
  bltu s7, t3, sweep
  beqz s5, no_abort
  beqz s6, no_load

  # an older AXI error behind which a younger TCM load finds a double-bit error
  li s8, TCM + 0x6010
  li s9, 0x80090000
  li s10, 8
  vsetvli x0, a2, e64, m1, ta, mu
pair:
  apb_write 0x020, 1
  la t0, fault_count
  ld s4, 0(t0)
  li t0, TB_CTRL
  li t1, TCM + 0x6010
  sd t1, 0(t0)
  vle64.v v20, (s9)
  vle64.v v16, (s8)
  la t0, fault_count
  ld t1, 0(t0)
  sub t1, t1, s4
  tb_expect t1, 2, 40
  addi t4, s4, 1
  andi t4, t4, 63
  slli t4, t4, 4
  la t3, fault_log
  add t3, t3, t4
  ld t4, 0(t3)
  tb_expect t4, 5, 41
  ld a4, 8(t3)
  tb_expect a4, 2, 42
  li a5, 0x80090010
  li a6, 0
  tb_expect_flog_regs 0x651, a4, a5, a6, 50
  addi t4, s4, 2
  andi t4, t4, 63
  slli t4, t4, 4
  la t3, fault_log
  add t3, t3, t4
  ld t4, 0(t3)
  tb_expect t4, 5, 43
  ld t4, 8(t3)
  tb_expect t4, 0, 44
  li t0, TB_CTRL + 0x10
  sd x0, 0(t0)
  addi s10, s10, -1
  bnez s10, pair

  # the same behind an AXI store whose first beat is answered with SLVERR
  li s11, 0x800a0000
  li s10, 8
store_pair:
  apb_write 0x020, 1
  la t0, fault_count
  ld s4, 0(t0)
  li t0, TB_CTRL
  li t1, TCM + 0x6010
  sd t1, 0(t0)
  vse64.v v8, (s11)
  vle64.v v16, (s8)
  la t0, fault_count
  ld t1, 0(t0)
  sub t1, t1, s4
  tb_expect t1, 2, 60
  addi t4, s4, 1
  andi t4, t4, 63
  slli t4, t4, 4
  la t3, fault_log
  add t3, t3, t4
  ld t4, 0(t3)
  tb_expect t4, 7, 61
  ld a4, 8(t3)
  tb_expect a4, 0, 62
  li a5, 0x800a0000
  li a6, 8
  tb_expect_flog_regs 0x671, a4, a5, a6, 70
  addi t4, s4, 2
  andi t4, t4, 63
  slli t4, t4, 4
  la t3, fault_log
  add t3, t3, t4
  ld t4, 0(t3)
  tb_expect t4, 5, 63
  ld t4, 8(t3)
  tb_expect t4, 0, 64
  li t0, TB_CTRL + 0x10
  sd x0, 0(t0)
  addi s10, s10, -1
  bnez s10, store_pair

  # the same behind an AXI load whose target never answers, ended by the response timeout
  apb_write 0x018, 200
  apb_write 0x020, 1
  la t0, fault_count
  ld s4, 0(t0)
  li t0, TB_CTRL
  li t1, TCM + 0x6010
  sd t1, 0(t0)
  li s11, 0x800b0000
  vle64.v v20, (s11)
  vle64.v v16, (s8)
  la t0, fault_count
  ld t1, 0(t0)
  sub t1, t1, s4
  tb_expect t1, 2, 80
  addi t4, s4, 1
  andi t4, t4, 63
  slli t4, t4, 4
  la t3, fault_log
  add t3, t3, t4
  ld t4, 0(t3)
  tb_expect t4, 5, 81
  ld a4, 8(t3)
  tb_expect a4, 0, 82
  li a5, 0x800b0000
  li a6, 0
  tb_expect_flog_regs 0x851, a4, a5, a6, 90
  li t0, TB_CTRL + 0x10
  sd x0, 0(t0)
  tb_release 0x800b0000
  tb_wait_quarantine 2000, 83
  apb_write 0x018, 1024
  tb_pass
bad_trap:
  tb_fail 16
bad_elem:
  tb_fail 17
no_abort:
  tb_fail 18
no_load:
  tb_fail 19
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "watchdog_tcm\n"
  .ascii "region 0x80090010 0x10 slverr\n"
  .ascii "region 0x800a0000 0x10 slverr\n"
  .ascii "region 0x800b0000 0x1000 hang\n"
  .ascii "core result_ready 0.3\n"
  .section .tcm, "aw"
  .set n, 1
  .rept 64
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 9)
  .set n, n + 1
  .endr
