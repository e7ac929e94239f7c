# classes: int,mem,idx,ecc
# harness: --saturate
# a narrow scatter whose element pairs merge in distinct words of bank 0, while the subordinate port holds
# its slot on every bank, is aborted by the watchdog in the middle of its held merges. The abort ends within
# the budget plus 32 cycles at some element k with nothing at or after k in memory, and the store resumed
# from k writes every element once
#include "tb.inc"
  tb_start
  li s0, TCM
  li a1, 64
  vsetvli x0, a1, e64, m8, ta, mu
  vle64.v v8, (s0)

  # element i writes byte i mod 2 of word i / 2 of bank 0
  li a1, 128
  vsetvli x0, a1, e16, m4, ta, mu
  vid.v v16
  vsrl.vi v20, v16, 1
  vsll.vi v20, v20, 6
  vand.vi v16, v16, 1
  vor.vv v16, v16, v20

  apb_write 0x014, 60
  li s1, TCM + 0x8000
  vsetvli x0, a1, e8, m2, ta, mu
scatter:
  vsuxei16.v v8, (s1), v16

  # one trap, a store access fault, logged by the watchdog with nothing after its element written
  la t0, fault_count
  ld t1, 0(t0)
  tb_expect t1, 1, 10
  la t0, fault_log + 16
  ld t1, 0(t0)
  tb_expect t1, 7, 11
  ld s2, 8(t0)
  apb_read t2, 0x020
  tb_expect t2, 0x971, 12
  apb_read t2, 0x024
  tb_expect_reg t2, s2, 13
  apb_read t2, 0x030
  tb_expect t2, 0, 14
  apb_write 0x020, 1

  # resume at the logged element with the default budget
  apb_write 0x014, 6096
  vsetvli x0, a1, e8, m2, ta, mu
  csrw vstart, s2
  vsuxei16.v v8, (s1), v16
  la t0, fault_count
  ld t1, 0(t0)
  tb_expect t1, 1, 15

  # the same once more for the ordered form
  apb_write 0x014, 60
  li s1, TCM + 0x9000
  vsetvli x0, a1, e8, m2, ta, mu
  vsoxei16.v v10, (s1), v16
  la t0, fault_count
  ld t1, 0(t0)
  tb_expect t1, 2, 20
  la t0, fault_log + 32
  ld s2, 8(t0)
  apb_write 0x020, 1
  apb_write 0x014, 6096
  vsetvli x0, a1, e8, m2, ta, mu
  csrw vstart, s2
  vsoxei16.v v10, (s1), v16

  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "watchdog 2\n"
  .ascii "watchdog_tcm\n"
  .section .tcm, "aw"
  .set n, 1
  .rept 64
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 3)
  .set n, n + 1
  .endr
