# classes: int,mem,ecc
# spike: no
# a watchdog abort of a store with a second store right behind it, for every budget from 40 to 140
# cycles, so the abort lands before, during and after the first store's last words. The first store
# writes one bank only, so it runs well past the harness's own register dumps, which the same budget
# must let through. Only the first store may be aborted: it traps at the first element not performed
# (tval 0) and is resumed from there, or it completes; the second store never traps by the watchdog.
# In the second form the second store's first word holds a double-bit error, and it traps there (tval
# its first element) whenever the first store completes; in the fourth the error is on its second
# word, and it traps at element 1. The fifth adds a third store, an ordered scatter over the second
# store's words. The later stores' addresses are a base plus mcause << 10, so after a trap of the
# first store they go elsewhere and a write left from their flushed issue stays in memory for the
# final compare
#include "tb.inc"

  .equ BUDGET_FIRST, 40
  .equ BUDGET_LAST, 140

# the trap's mepc and mtval are logged beside the handler's own record
  .macro log_trap
  .align 2
log_trap_entry:
  la t3, fault_count
  ld t4, 0(t3)
  addi t4, t4, 1
  andi t4, t4, 63
  slli t4, t4, 4
  la t3, trap_pc_log
  add t3, t3, t4
  csrr t0, mepc
  sd t0, 0(t3)
  csrr t0, mtval
  sd t0, 8(t3)
  j trap_handler
  .endm

  .macro set_budget reg
  li t6, TB_APB + 0x014
  sw \reg, 0(t6)
  .endm

# a5 = the entry of trap_pc_log for trap number \count
  .macro trap_entry count
  andi a5, \count, 63
  slli a5, a5, 4
  la t6, trap_pc_log
  add a5, a5, t6
  .endm

# resumes the first store from the vstart of trap \count with the default budget
  .macro resume_first count, lmul_setup
  li t5, 4096
  set_budget t5
  andi a6, \count, 63
  slli a6, a6, 4
  la t6, fault_log
  add a6, a6, t6
  ld a6, 8(a6)
  \lmul_setup
  csrw vstart, a6
  .endm

  tb_start
  la t0, log_trap_entry
  csrw mtvec, t0
  apb_write 0x020, 1
  li s0, TCM
  li a1, 64
  vsetvli x0, a1, e64, m8, ta, mu
  vle64.v v8, (s0)
  vsetivli x0, 8, e64, m1, ta, mu
  vadd.vi v1, v9, 1

  # first form: 64 full words in bank 0, then a narrow store of three words
  li s11, 64
  li s1, TCM + 0x2000
  li s2, TCM + 0x4000
  li s3, BUDGET_FIRST
  li s4, BUDGET_LAST
form1:
  li a1, 64
  vsetvli x0, a1, e64, m8, ta, mu
  vadd.vi v8, v8, 1
  set_budget s3
  apb_read s10, 0x064
  la t6, fault_count
  ld s6, 0(t6)
  li t0, 0
first1:
  vsse64.v v8, (s1), s11
  slli a5, t0, 10
  add a5, a5, s2
  addi a5, a5, 1
  li a2, 19
  vsetvli x0, a2, e8, m1, ta, mu
second1:
  vse8.v v1, (a5)
  la t6, fault_count
  ld s7, 0(t6)
  beq s7, s6, quiet1
  addi s6, s6, 1
  beq s7, s6, 1f
  tb_fail 10
1:
  trap_entry s7
  ld t5, 0(a5)
  la t6, first1
  beq t5, t6, 2f
  tb_fail 11
2:
  ld t5, 8(a5)
  tb_expect t5, 0, 12
  resume_first s7, "vsetvli x0, a1, e64, m8, ta, mu"
  vsse64.v v8, (s1), s11
  la t6, fault_count
  ld s6, 0(t6)
  tb_expect_reg s6, s7, 13
  j next1
quiet1:
  apb_read t5, 0x064
  beq t5, s10, next1
  la t6, quiet_aborts + 0
  ld t5, 0(t6)
  addi t5, t5, 1
  sd t5, 0(t6)
next1:
  li t5, 4096
  set_budget t5
  addi s2, s2, 32
  addi s3, s3, 1
  ble s3, s4, form1

  # second form: the same with a double-bit error on the narrow store's first word
  li s1, TCM + 0x8000
  li s2, TCM + 0xa000
  li s3, BUDGET_FIRST
form2:
  li a1, 64
  vsetvli x0, a1, e64, m8, ta, mu
  vadd.vi v8, v8, 1
  li t6, TB_CTRL
  sd s2, 0(t6)
  set_budget s3
  apb_read s10, 0x064
  la t6, fault_count
  ld s6, 0(t6)
  li t0, 0
first2:
  vsse64.v v8, (s1), s11
  slli a5, t0, 10
  add a5, a5, s2
  addi a5, a5, 1
  li a2, 19
  vsetvli x0, a2, e8, m1, ta, mu
second2:
  vse8.v v1, (a5)
  la t6, fault_count
  ld s7, 0(t6)
  addi s6, s6, 1
  beq s7, s6, 1f
  tb_fail 20
1:
  trap_entry s7
  ld t5, 0(a5)
  la t6, first2
  beq t5, t6, 3f
  la t6, second2
  beq t5, t6, 2f
  tb_fail 21
2:
  # the second store's own double-bit error
  ld t5, 8(a5)
  addi t6, s2, 1
  tb_expect_reg t5, t6, 22
  apb_read t5, 0x064
  beq t5, s10, next2
  la t6, quiet_aborts + 8
  ld t5, 0(t6)
  addi t5, t5, 1
  sd t5, 0(t6)
  j next2
3:
  ld t5, 8(a5)
  tb_expect t5, 0, 23
  resume_first s7, "vsetvli x0, a1, e64, m8, ta, mu"
  vsse64.v v8, (s1), s11
  la t6, fault_count
  ld s6, 0(t6)
  tb_expect_reg s6, s7, 24
next2:
  li t5, 4096
  set_budget t5
  li t6, TB_CTRL + 0x10
  sd x0, 0(t6)
  addi s2, s2, 32
  addi s3, s3, 1
  ble s3, s4, form2

  # third form: 64 partial words in bank 0 first, then full words
  li s1, TCM + 0xd002
  li s2, TCM + 0x10000
  li s3, BUDGET_FIRST
form3:
  li a1, 64
  vsetvli x0, a1, e16, m2, ta, mu
  vadd.vi v8, v8, 1
  set_budget s3
  apb_read s10, 0x064
  la t6, fault_count
  ld s6, 0(t6)
  li t0, 0
first3:
  vsse16.v v8, (s1), s11
  slli a5, t0, 10
  add a5, a5, s2
  vsetivli x0, 4, e64, m1, ta, mu
second3:
  vse64.v v1, (a5)
  la t6, fault_count
  ld s7, 0(t6)
  beq s7, s6, quiet3
  addi s6, s6, 1
  beq s7, s6, 1f
  tb_fail 30
1:
  trap_entry s7
  ld t5, 0(a5)
  la t6, first3
  beq t5, t6, 2f
  tb_fail 31
2:
  ld t5, 8(a5)
  tb_expect t5, 0, 32
  resume_first s7, "vsetvli x0, a1, e16, m2, ta, mu"
  vsse16.v v8, (s1), s11
  la t6, fault_count
  ld s6, 0(t6)
  tb_expect_reg s6, s7, 33
  j next3
quiet3:
  apb_read t5, 0x064
  beq t5, s10, next3
  la t6, quiet_aborts + 16
  ld t5, 0(t6)
  addi t5, t5, 1
  sd t5, 0(t6)
next3:
  li t5, 4096
  set_budget t5
  addi s2, s2, 32
  addi s3, s3, 1
  ble s3, s4, form3


  # fourth form: the second form with the double-bit error on the narrow store's second word, which
  # it writes in part, so its first word is clean and it traps at element 1
  li s1, TCM + 0x13000
  li s2, TCM + 0x14000
  li s3, BUDGET_FIRST
  li s5, 8
form4:
  li a1, 64
  vsetvli x0, a1, e64, m8, ta, mu
  vadd.vi v8, v8, 1
  addi t5, s2, 8
  li t6, TB_CTRL
  sd t5, 0(t6)
  set_budget s3
  apb_read s10, 0x064
  la t6, fault_count
  ld s6, 0(t6)
  li t0, 0
first4:
  vsse64.v v8, (s1), s11
  slli a5, t0, 10
  add a5, a5, s2
  addi a5, a5, 1
  vsetivli x0, 3, e8, m1, ta, mu
second4:
  vsse8.v v1, (a5), s5
  la t6, fault_count
  ld s7, 0(t6)
  addi s6, s6, 1
  beq s7, s6, 1f
  tb_fail 40
1:
  trap_entry s7
  ld t5, 0(a5)
  la t6, first4
  beq t5, t6, 3f
  la t6, second4
  beq t5, t6, 2f
  tb_fail 41
2:
  ld t5, 8(a5)
  addi t6, s2, 9
  tb_expect_reg t5, t6, 42
  andi a6, s7, 63
  slli a6, a6, 4
  la t6, fault_log
  add a6, a6, t6
  ld t5, 8(a6)
  tb_expect t5, 1, 43
  apb_read t5, 0x064
  beq t5, s10, next4
  la t6, quiet_aborts + 24
  ld t5, 0(t6)
  addi t5, t5, 1
  sd t5, 0(t6)
  j next4
3:
  ld t5, 8(a5)
  tb_expect t5, 0, 44
  resume_first s7, "vsetvli x0, a1, e64, m8, ta, mu"
  vsse64.v v8, (s1), s11
  la t6, fault_count
  ld s6, 0(t6)
  tb_expect_reg s6, s7, 45
next4:
  li t5, 4096
  set_budget t5
  li t6, TB_CTRL + 0x10
  sd x0, 0(t6)
  addi s2, s2, 32
  addi s3, s3, 1
  ble s3, s4, form4


  # fifth form: the first form with an ordered scatter over the narrow store's words behind it
  li s1, TCM + 0x1000
  li s2, TCM + 0x1c000
  li s3, BUDGET_FIRST
  vsetivli x0, 4, e8, m1, ta, mu
  vid.v v3
  li t0, 5
  vmul.vx v3, v3, t0
form5:
  li a1, 64
  vsetvli x0, a1, e64, m8, ta, mu
  vadd.vi v8, v8, 1
  set_budget s3
  apb_read s10, 0x064
  la t6, fault_count
  ld s6, 0(t6)
  li t0, 0
first5:
  vsse64.v v8, (s1), s11
  slli a5, t0, 10
  add a5, a5, s2
  addi a5, a5, 1
  li a2, 19
  vsetvli x0, a2, e8, m1, ta, mu
  vse8.v v1, (a5)
  addi a6, a5, -1
  vsetivli x0, 4, e8, m1, ta, mu
  vsoxei8.v v2, (a6), v3
  la t6, fault_count
  ld s7, 0(t6)
  beq s7, s6, quiet5
  addi s6, s6, 1
  beq s7, s6, 1f
  tb_fail 50
1:
  trap_entry s7
  ld t5, 0(a5)
  la t6, first5
  beq t5, t6, 2f
  tb_fail 51
2:
  ld t5, 8(a5)
  tb_expect t5, 0, 52
  resume_first s7, "vsetvli x0, a1, e64, m8, ta, mu"
  vsse64.v v8, (s1), s11
  la t6, fault_count
  ld s6, 0(t6)
  tb_expect_reg s6, s7, 53
  j next5
quiet5:
  apb_read t5, 0x064
  beq t5, s10, next5
  la t6, quiet_aborts + 32
  ld t5, 0(t6)
  addi t5, t5, 1
  sd t5, 0(t6)
next5:
  li t5, 4096
  set_budget t5
  addi s2, s2, 32
  addi s3, s3, 1
  ble s3, s4, form5

  # aborts that ended without a trap of the first store, per form, in the log as program markers
  li t6, TB_CTRL + 0x18
  la t5, quiet_aborts
  ld t4, 0(t5)
  sd t4, 0(t6)
  ld t4, 8(t5)
  sd t4, 0(t6)
  ld t4, 16(t5)
  sd t4, 0(t6)
  ld t4, 24(t5)
  sd t4, 0(t6)
  ld t4, 32(t5)
  sd t4, 0(t6)
  tb_pass
  log_trap
  tb_handler
  .section .data
resume_table: .dword 0
  .align 3
trap_pc_log: .space 1024
quiet_aborts: .dword 0, 0, 0, 0, 0
  .section .tbcfg
  .ascii "watchdog 16\n"
  .ascii "watchdog_tcm\n"
  .section .tcm, "aw"
  .set n, 1
  .rept 64
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 5)
  .set n, n + 1
  .endr
