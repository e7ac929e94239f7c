# classes: int,mem,stride
# spike: no
# long strided TCM loads and stores whose length steps past a fixed watchdog budget, so some abort lands
# after the last element is performed and the access completes without a trap; each access is followed
# by a run of TCM loads and stores that takes every window tag, and all must match the reference model.
# The watchdog aborts TCM accesses, which Spike does not model, so the program does not run there
#include "tb.inc"

# TCM loads and stores on every window tag
.macro follow
  vsetivli x0, 4, e64, m1, ta, ma
  .rept 9
  vse64.v v4, (s1)
  vle64.v v12, (s1)
  .endr
  vadd.vi v4, v4, 1
.endm

  tb_start
  li s1, TCM + 0x6000
  li s2, TCM + 0x8000
  li s3, 8
  vsetivli x0, 4, e64, m1, ta, ma
  vid.v v4
  li t0, 512
  vsetvli x0, t0, e8, m8, ta, ma
  vid.v v16

  apb_write 0x014, 100
  li s4, 216
loop:
  vsetvli x0, s4, e8, m8, ta, ma
  vlse8.v v24, (s2), s3
  follow
  addi s4, s4, 1
  vsetvli x0, s4, e8, m8, ta, ma
  vsse8.v v16, (s2), s3
  follow
  addi s4, s4, 1
  li t0, 512
  bltu s4, t0, loop

  # a register dump after a trap must not meet the short budget
  apb_write 0x014, 4096
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "watchdog_tcm\n"
  .ascii "max_cycles 800000\n"
