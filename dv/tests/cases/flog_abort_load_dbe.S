# classes: int,mem,ecc
# spike: no
# A strided store of 64 elements into one bank, aborted by the watchdog, with a younger vle64.v
# behind it whose element 0 reads a double-bit error in bank 2, so it has no element to write and
# reports its fault at once. The budget sweeps so that the load's error is found after the abort,
# before it (the load's report then reaches the register block ahead of the abort's result, which
# the core holds back), or the store completes and the load traps alone. The fault log holds the
# first trap of every round: source 9, the abort's element, tval 0 and at most the elements from
# there on written, or source 5, element 0, the word's address and nothing written. An aborted store
# is resumed from vstart and the load is done again
#include "tb.inc"

  tb_start
  li s0, TCM
  li a1, 64
  vsetvli x0, a1, e64, m8, ta, mu
  vle64.v v8, (s0)
  vadd.vi v8, v8, 3
  li s0, TCM + 0x8000
  li s1, TCM + 0x6010
  li a3, 64
  li a2, 8
  li s7, 30
  li s5, 0
  li s6, 0

sweep:
  apb_write 0x020, 1
  la t0, fault_count
  ld s4, 0(t0)
  li t0, TB_CTRL + 0x10
  sd x0, 0(t0)
  li t0, TB_CTRL
  li t1, TCM + 0x6010
  sd t1, 0(t0)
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
  li a5, TCM + 0x6010
  li a6, 0
  tb_expect_flog_regs 0x551, a4, a5, a6, 30
  addi s6, s6, 1

next:
  addi s7, s7, 4
  li t3, 150
  bltu s7, t3, sweep
  li t0, TB_CTRL + 0x10
  sd x0, 0(t0)
  beqz s5, no_abort
  beqz s6, no_load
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
  .ascii "core result_ready 0.3\n"
  .section .tcm, "aw"
  .set n, 1
  .rept 64
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 9)
  .set n, n + 1
  .endr
