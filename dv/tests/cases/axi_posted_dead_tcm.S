# classes: int,mem,axi,axierr
# spike: no
# a posted store traps at burst 0 on SLVERR while its later bursts wait at a target that takes two
# beats and then holds WREADY low; a store to the TCM alone then completes at once without waiting
# for those abandoned writes, well inside a watchdog budget of 300 cycles
#include "tb.inc"
  tb_start
  apb_write 0x004, 0x3
  li t6, 64
  vsetvli x0, t6, e64, m8, ta, ma
  vid.v v8
  vadd.vi v8, v8, 1
  li s5, 0x800F0000
  vse64.v v8, (s5)
  tb_expect_fault 1, 7, 0, 10
  li s6, TCM + 0x2000
  vse64.v v8, (s6)
  fence
  la t6, fault_count
  ld s1, 0(t6)
  tb_expect s1, 1, 11
  ld s1, 504(s6)
  tb_expect s1, 64, 12

  # the target answers the abandoned writes and the quarantine ends
  tb_release 0x800F0080
  tb_wait_quarantine 4000, 13
  apb_write 0x004, 0x2
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "region 0x800F0000 0x80 slverr\n"
  .ascii "region 0x800F0080 0x180 hangdata\n"
  .ascii "latency 20 20\n"
  .ascii "wdog_budget 300\n"
