# classes: int,mem,pmp
# spike: no
# the PMP registers and the privilege mode change and the next vector access is issued in the first cycle
# the mirror's setup time allows, each access checked against the new setting
#include "tb.inc"
  tb_start
  li s0, TCM
  li s1, TCM + 0x8000
  li s2, TCM + 0x9000
  li s3, TCM + 0xa000
  vsetivli x0, 8, e64, m1, ta, mu
  vle64.v v8, (s0)

  # machine mode, no region: allowed
  vse64.v v8, (s1)

  # region 0 locked read-only over s1: the store right after faults, the load passes
  li t0, (TCM + 0x8000) >> 2 | 0x1ff
  csrw pmpaddr0, t0
  li t0, 0x99
  csrw pmpcfg0, t0
  vse64.v v8, (s1)
  tb_expect_fault 1, 7, 0, 10
  vle64.v v9, (s1)

  # region 1 read-write over s2, then user mode: the store right after the mode change passes, an
  # access outside every region faults
  li t0, (TCM + 0x9000) >> 2 | 0x1ff
  csrw pmpaddr1, t0
  li t0, 0x1b99
  csrw pmpcfg0, t0
  li t0, 0x1800
  csrc mstatus, t0
  la t0, user
  csrw mepc, t0
  mret
user:
  vse64.v v8, (s2)
  vle64.v v10, (s3)
  tb_expect_fault 2, 5, 0, 11
  vle64.v v11, (s2)

  li s8, TB_CTRL
  ld t1, 0x58(s8)
  li t2, 2
  bgeu t1, t2, 1f
  tb_fail 12
1:
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "eager\n"
  .ascii "mirror_edge 2\n"
  .section .tcm, "aw"
  .set n, 1
  .rept 8
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 23)
  .set n, n + 1
  .endr
