# classes: int,mem,axi,axierr
# a 512-byte load whose first 8-beat burst answers SLVERR on its fourth beat faults at the first element of
# that beat with the earlier elements written; loads and stores resumed from vstart start a new run there
#include "tb.inc"
  tb_start
  li t0, 512
  vsetvli x0, t0, e8, m8, ta, ma
  vid.v v16
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  vmv.v.i v8, 7

  # beat 3 holds elements 6 and 7
  li s0, 0x800b0000
  vle64.v v8, (s0)
  tb_expect_fault 1, 5, 6, 1
  apb_read s1, 0x020
  tb_expect s1, 0x651, 2
  apb_read s1, 0x024
  tb_expect s1, 6, 3
  apb_read s1, 0x028
  tb_expect s1, 0x800b0030, 4
  apb_write 0x020, 1

  # the load resumed from element 6 at a good copy, then a store resumed from element 5
  li s1, 0x800b1000
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  li t1, 6
  csrw vstart, t1
  vle64.v v8, (s1)
  li s2, 0x800b2000
  li t1, 5
  csrw vstart, t1
  vse64.v v16, (s2)
  fence
  ld a0, 0x28(s2)
  ld a1, 0x20(s2)
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .l2data, "aw"
  .set n, 1
  .rept 64
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 9)
  .set n, n + 1
  .endr
  .section .tbcfg
  .ascii "axi_burst_beats 8\n"
  .ascii "region 0x800b0030 0x10 slverr\n"
  .ascii "axi_window 0x800b1000 0x2000\n"
  .ascii "ar 0x800b1030 7 4\n"
  .ascii "ar 0x800b10b0 7 4\n"
  .ascii "ar 0x800b1130 7 4\n"
  .ascii "ar 0x800b11b0 4 4\n"
  .ascii "aw 0x800b2028 7 4\n"
  .ascii "aw 0x800b20a0 7 4\n"
  .ascii "aw 0x800b2120 7 4\n"
  .ascii "aw 0x800b21a0 5 4\n"
