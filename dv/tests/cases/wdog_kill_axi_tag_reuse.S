# classes: int,mem,axi,stride,axierr
# short unit-stride and strided accesses to targets that never answer send every address at once and
# are then aborted by a small watchdog budget; the TCM loads and stores after each abort take every window
# tag in turn and must complete with the reference model's values
#include "tb.inc"

# s1 walks the TCM buffer, v4 holds the value stored next
.macro sweep_one fill
  .rept \fill
  vadd.vi v8, v8, 1
  .endr
  vse64.v v4, (s1)
  vle64.v v12, (s1)
  vadd.vi v4, v4, 3
  addi s1, s1, 32
.endm

# every distance from the aborted access to a TCM load and store, past two turns of the window
.macro sweep
  vsetivli x0, 4, e64, m1, ta, ma
  .set fill, 0
  .rept 34
  sweep_one (fill % 17)
  .set fill, fill + 1
  .endr
.endm

# the hung target answers late, which ends the quarantine
.macro release addr, code
  tb_release \addr
  tb_wait_quarantine 4000, \code
  apb_write 0x020, 1
.endm

  tb_start
  apb_write 0x018, 60000
  li s1, TCM + 0x2000
  vsetivli x0, 4, e64, m1, ta, ma
  vid.v v4
  vmv.v.i v8, 0

  # unit-stride load of one element group
  apb_write 0x014, 64
  li s5, 0x0040
  vle64.v v16, (s5)
  tb_expect_fault 1, 5, 0, 1
  sweep
  release 0x0000, 2

  # unit-stride store of one element group
  apb_write 0x014, 72
  li s5, 0x1040
  vse64.v v4, (s5)
  tb_expect_fault 2, 7, 0, 3
  sweep
  release 0x1000, 4

  # strided load, four elements in flight
  apb_write 0x014, 80
  li s5, 0x2040
  li s6, 0x100
  vlse64.v v16, (s5), s6
  tb_expect_fault 3, 5, 0, 5
  sweep
  release 0x2000, 6

  # strided store, four elements in flight
  apb_write 0x014, 96
  li s5, 0x3040
  vsse64.v v4, (s5), s6
  tb_expect_fault 4, 7, 0, 7
  sweep
  release 0x3000, 8

  # a longer budget, so the abort comes well after the last address
  apb_write 0x014, 200
  li s5, 0x4040
  vle64.v v16, (s5)
  tb_expect_fault 5, 5, 0, 9
  sweep
  release 0x4000, 10

  # the last words stored and loaded
  addi s1, s1, -32
  ld s2, 0(s1)
  vmv.x.s s3, v12
  tb_expect_reg s2, s3, 11
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "region 0x0 0x1000 hang\n"
  .ascii "region 0x1000 0x1000 hang\n"
  .ascii "region 0x2000 0x1000 hang\n"
  .ascii "region 0x3000 0x1000 hang\n"
  .ascii "region 0x4000 0x1000 hang\n"
  .ascii "watchdog 5\n"
  .ascii "check 0x10002000 0x2000\n"
