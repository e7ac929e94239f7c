# classes: int,mem,ecc,illegal
# spike: no
# A younger fault that the flush of an older trap drops leaves nothing in the fault log. A strided
# store of 64 elements into one bank is aborted by the watchdog while a younger vle64.v behind it
# has found a double-bit error at element 0 and reported it. The handler clears the error and
# resumes the store, so the load is done again without a fault. The log holds the abort alone
# (source 9, its element, tval 0), and after a clear the next trap, a load at 2^40, is logged with
# its own fields. Rounds in which the store completes trap at the load (source 5). Then an illegal
# instruction behind a slow store, with the same younger load: the log holds the illegal
# instruction, its bits as tval and nothing written
#include "tb.inc"

  tb_start
  li s0, TCM
  li a1, 64
  vsetvli x0, a1, e64, m8, ta, mu
  vle64.v v8, (s0)
  vadd.vi v8, v8, 7
  li s0, TCM + 0x8000
  li s1, TCM + 0x6010
  li s2, (1 << 40) - 24
  li a3, 64
  li a2, 8
  li s7, 30
  li s5, 0
  li s6, 0
  vsetvli x0, a2, e64, m1, ta, mu
  li t0, 0x08
  vmv.s.x v0, t0

sweep:
  apb_write 0x020, 1
  la t0, fault_count
  ld s4, 0(t0)
  li t0, TB_CTRL
  li t1, TCM + 0x6010
  sd t1, 0(t0)
  li t6, TB_APB + 0x014
  sw s7, 0(t6)
  vsetvli x0, a1, e64, m8, ta, mu
store:
  vsse64.v v8, (s0), a3
  vsetvli x0, a2, e64, m1, ta, mu
  vle64.v v16, (s1)
  apb_write 0x014, 4096
  li t0, TB_CTRL + 0x10
  sd x0, 0(t0)

  # one trap either way: the abort is resumed, the load is skipped
  la t0, fault_count
  ld t1, 0(t0)
  sub t1, t1, s4
  tb_expect t1, 1, 10
  addi t4, s4, 1
  andi t4, t4, 63
  slli t4, t4, 4
  la t3, fault_log
  add t3, t3, t4
  ld t4, 0(t3)
  ld a4, 8(t3)
  li t3, 5
  beq t4, t3, load_first

  tb_expect t4, 7, 11
  li t4, 64
  bgeu a4, t4, bad_elem
  li a5, 0
  sub a6, t4, a4
  tb_expect_flog_regs 0x971, a4, a5, a6, 20
  apb_write 0x020, 1
  vle64.v v14, (s2), v0.t
  la t0, fault_count
  ld t1, 0(t0)
  sub t1, t1, s4
  tb_expect t1, 2, 12
  li a4, 3
  li a5, 1 << 40
  li a6, 0
  tb_expect_flog_regs 0x451, a4, a5, a6, 30
  addi s5, s5, 1
  j next

load_first:
  tb_expect a4, 0, 13
  li a5, TCM + 0x6010
  li a6, 0
  tb_expect_flog_regs 0x551, a4, a5, a6, 40
  addi s6, s6, 1

next:
  addi s7, s7, 4
  li t3, 150
  bltu s7, t3, sweep
  beqz s5, no_abort
  beqz s6, no_load

  # an illegal instruction behind a slow store, a younger load's error dropped by its flush
  la t0, illegal
  lwu s8, 0(t0)
  li s9, 6
pair:
  apb_write 0x020, 1
  la t0, fault_count
  ld s4, 0(t0)
  li t0, TB_CTRL
  li t1, TCM + 0x6010
  sd t1, 0(t0)
  vsetvli x0, a1, e64, m8, ta, mu
  vsse64.v v8, (s0), a3
  vsetivli x0, 8, e64, m2, ta, mu
illegal:
  vadd.vv v2, v4, v3
  vsetvli x0, a2, e64, m1, ta, mu
  vle64.v v16, (s1)
  li t0, TB_CTRL + 0x10
  sd x0, 0(t0)
  la t0, fault_count
  ld t1, 0(t0)
  sub t1, t1, s4
  tb_expect t1, 1, 50
  li a4, 0
  li a6, 0
  tb_expect_flog_regs 0x121, a4, s8, a6, 60
  addi s9, s9, -1
  bnez s9, pair
  tb_pass
bad_elem:
  tb_fail 14
no_abort:
  tb_fail 15
no_load:
  tb_fail 16

# the handler logs mcause and vstart like the common one, clears the injected errors and the small
# budget on every trap, resumes the store from vstart and skips any other faulting instruction
trap_handler:
  csrr t0, mcause
  csrr t1, mepc
  csrr t2, vstart
  la t3, fault_count
  ld t4, 0(t3)
  addi t4, t4, 1
  sd t4, 0(t3)
  andi t4, t4, 63
  slli t4, t4, 4
  la t3, fault_log
  add t3, t3, t4
  sd t0, 0(t3)
  sd t2, 8(t3)
  li t4, TB_CTRL + 0x10
  sd x0, 0(t4)
  li t4, TB_APB + 0x014
  li t3, 4096
  sw t3, 0(t4)
  la t3, store
  beq t1, t3, 1f
  csrwi vstart, 0
  addi t1, t1, 4
  csrw mepc, t1
1:
  mret

  .section .tohost, "aw"
  .align 6
  .globl tohost
tohost: .dword 0
  .align 6
  .globl fromhost
fromhost: .dword 0

  .data
  .align 3
fault_count: .dword 0
fault_log: .space 1024
  .section .tbcfg
  .ascii "watchdog_tcm\n"
  .ascii "core result_ready 0.3\n"
  .section .tcm, "aw"
  .set n, 1
  .rept 64
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 13)
  .set n, n + 1
  .endr
