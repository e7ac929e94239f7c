# classes: int,mem,seg,idx,stride,mask
# spike: no
# watchdog aborts of segment loads with several groups of fields in the hold buffer, for every budget
# from 40 to 110 cycles, so the abort lands before, in and after the walk of each group. Every
# segment lies in bank 0, so the access runs well past the harness's own register dumps. The load
# traps at the first element not performed (tval 0), or completes, and the registers are compared at
# the trap, with the fields of every earlier segment written and nothing of the later ones; the
# trapped load is then resumed from its vstart. A masked load of another register follows each one
#include "tb.inc"

  .equ BUDGET_FIRST, 40
  .equ BUDGET_LAST, 110

  .macro set_budget reg
  li t6, TB_APB + 0x014
  sw \reg, 0(t6)
  .endm

# \op is the segment load under test; it is resumed from the vstart of its trap with the default budget
  .macro sweep label, setup, op
  li s3, BUDGET_FIRST
\label\()_loop:
  vsetvli t1, x0, e64, m8, ta, mu
  vmv.v.i v8, -1
  \setup
  set_budget s3
  la t6, fault_count
  ld s6, 0(t6)
\label:
  \op
  vsetivli x0, 16, e8, m1, tu, mu
  vle8.v v30, (s4), v0.t
  la t6, fault_count
  ld s7, 0(t6)
  li t5, 4096
  set_budget t5
  beq s7, s6, \label\()_next
  addi s6, s6, 1
  beq s7, s6, 1f
  tb_fail 10
1:
  andi a6, s7, 63
  slli a6, a6, 4
  la t6, fault_log
  add a6, a6, t6
  ld t5, 0(a6)
  tb_expect t5, 5, 11
  ld a6, 8(a6)
  \setup
  csrw vstart, a6
  \op
\label\()_next:
  addi s3, s3, 1
  li t5, BUDGET_LAST
  ble s3, t5, \label\()_loop
  .endm

  tb_start
  li s1, TCM + 0x2000
  li s4, TCM + 0x100
  li t0, 0x6db6db6db6db6db6
  vsetivli x0, 1, e64, m1, tu, mu
  vmv.s.x v0, t0
  # 16-bit offsets i * 64, every segment in bank 0
  li a1, 64
  vsetvli x0, a1, e16, m2, ta, mu
  vid.v v24
  vsll.vi v24, v24, 6

  # eight fields of bytes, four groups of sixteen segments
  sweep seg8, "li a1, 64; vsetvli x0, a1, e8, m1, tu, mu", "vluxseg8ei16.v v8, (s1), v24"
  # three fields of bytes, two of every three segments active
  sweep seg3, "li a1, 64; vsetvli x0, a1, e8, m1, tu, mu", "vluxseg3ei16.v v8, (s1), v24, v0.t"
  # four strided fields of halves at LMUL 2, one segment per bank 0 word
  li s5, 64
  sweep seg4, "li a1, 64; vsetvli x0, a1, e16, m2, tu, mu", "vlsseg4e16.v v8, (s1), s5"

  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "watchdog 8\n"
  .ascii "watchdog_tcm\n"
  .section .tcm, "aw"
  .space 0x2000
  .set n, 1
  .rept 512
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 7)
  .set n, n + 1
  .endr
