# classes: int,mem,idx,axi,axierr
# an indexed load whose element 0 gets SLVERR while the read of element 1, to a target that never
# answers, is already in flight: the load faults at element 0, and a store to an answering range
# follows once the load has been reported
#include "tb.inc"
  tb_start
  apb_write 0x018, 200
  vsetivli x0, 2, e64, m1, ta, mu
  la s1, offsets
  vle64.v v4, (s1)
  li s0, 0x20000000
  vluxei64.v v8, (s0), v4
  tb_expect_fault 1, 5, 0, 10
  li s5, 0x80080200
  vse64.v v4, (s5)
  tb_expect_fault 1, 5, 0, 11
  tb_pass
  tb_handler
  .section .data
  .align 3
resume_table: .dword 0
offsets: .dword 0, 0x02000000
  .section .tbcfg
  .ascii "region 0x20000000 0x1000 slverr\n"
  .ascii "region 0x22000000 0x1000 hang\n"
