# classes: int,mem,idx,axi,axierr
# an indexed load whose element 0 gets SLVERR while the read of element 1, to a target that never
# answers, is already in flight: the load faults at element 0, the abandoned read keeps the port in
# quarantine, so a store to an answering range is refused until the target answers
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
  tb_expect_fault 2, 7, 0, 11
  apb_read s1, 0x008
  tb_expect_bits s1, 0x1, 0x1, 12

  # the target answers the abandoned read, and the store goes through
  tb_release 0x22000000
  tb_wait_quarantine 2000, 13
  vse64.v v4, (s5)
  tb_expect_fault 2, 7, 0, 14
  fence
  ld s1, 8(s5)
  tb_expect s1, 0x02000000, 15
  tb_pass
  tb_handler
  .section .data
  .align 3
resume_table: .dword 0
offsets: .dword 0, 0x02000000
  .section .tbcfg
  .ascii "region 0x20000000 0x1000 slverr\n"
  .ascii "region 0x22000000 0x1000 hang\n"
