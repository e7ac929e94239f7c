# classes: int,mem,mul,illegal,misalign
# harness: --reset-at 3000
# then: reset_first_trap.S
# traps back to back while the core takes results rarely and keeps the instruction buffer full; the harness
# resets the design while a trap message waits for the core
#include "tb.inc"
  tb_start
  li s0, TCM
  li s1, TCM + 0x2000
  li s2, 100000
  vsetivli x0, 8, e64, m1, ta, ma
  vle64.v v1, (s0)
1:
  addi a0, s0, 4
  vle64.v v2, (a0)
  vse64.v v1, (s1)
  vadd.vv v3, v1, v1
  vdivu.vv v4, v1, v3
  li a1, 0x3f
  vsetvl x0, s2, a1
  vadd.vv v5, v1, v1
  vsetivli x0, 8, e64, m1, ta, ma
  vse64.v v3, (s1)
  addi s2, s2, -1
  bnez s2, 1b
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tcm, "aw"
  .set n, 1
  .rept 64
  .dword (n * 0x9e3779b97f4a7c15) | 1
  .set n, n + 1
  .endr
  .section .tbcfg
  .ascii "core result_ready 0.03\n"
  .ascii "core issue_valid 1\n"
  .ascii "core commit_delay 10\n"
  .ascii "reset_on_trap\n"
  .ascii "witness reset_trap_held 1\n"
  .ascii "witness reset_buffer_full 1\n"
