# classes: int,mem,axi
# two unit-stride stores that meet on word 0x20, the first ending on its first copy and the second
# starting on its repeat, sixteen instructions apart so that the second can take the issue-queue slot and
# window tag of the first: the second store's first word never joins the first store's run, so each
# store is one burst of its own
#include "tb.inc"
  tb_start
  li t0, 512
  vsetvli x0, t0, e8, m8, ta, ma
  vid.v v16
  vadd.vi v16, v16, 1
  li s1, TCM + 0x400
  vsetivli x0, 8, e32, m1, ta, ma
  vse32.v v16, (s1)
  fence

  li s0, 0x800f0004
  li s2, 0x800f0024
  vse32.v v16, (s0)
  vle32.v v1, (s1)
  vle32.v v2, (s1)
  vle32.v v3, (s1)
  vle32.v v4, (s1)
  vle32.v v5, (s1)
  vle32.v v6, (s1)
  vle32.v v7, (s1)
  vadd.vv v8, v1, v2
  vadd.vv v9, v1, v3
  vadd.vv v10, v1, v4
  vadd.vv v11, v1, v5
  vadd.vv v12, v1, v6
  vadd.vv v13, v1, v7
  vadd.vv v14, v2, v3
  vadd.vv v15, v2, v4
  vse32.v v17, (s2)
  fence

  li s0, 0x800f0020
  ld a0, 0(s0)
  tb_check a0, 0x44434241201f1e1d, 1
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "axi_burst_beats 8\n"
  .ascii "axi_window 0x800f0000 0x1000\n"
  .ascii "aw 0x800f0000 2 4\n"
  .ascii "aw 0x800f0020 2 4\n"
