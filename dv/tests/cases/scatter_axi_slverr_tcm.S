# classes: int,mem,idx,axi,axierr
# vsuxei64 and vsoxei64 with vl = 2: element 0 goes to an AXI target that answers SLVERR and element 1 is a
# full TCM word. The store faults at element 0 and element 1 never reaches memory
#include "tb.inc"
  tb_start
  li s0, TCM
  li a1, 8
  vsetvli x0, a1, e64, m1, ta, mu
  vle64.v v8, (s0)
  li t0, 0x80090000
  li t1, TCM + 0x8008
  vmv.v.x v16, t1
  vmv.s.x v16, t0
  vsetivli x0, 2, e64, m1, ta, mu
  vsuxei64.v v8, (zero), v16
  tb_expect_fault 1, 7, 0, 10
  li t0, 0x80090000
  li t1, TCM + 0x8010
  vmv.v.x v16, t1
  vmv.s.x v16, t0
  vsoxei64.v v8, (zero), v16
  tb_expect_fault 2, 7, 0, 11

  # the TCM words are untouched
  li s1, TCM + 0x8008
  ld a0, 0(s1)
  ld a1, 8(s1)
  tb_expect a0, 0, 12
  tb_expect a1, 0, 13
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "region 0x80090000 0x100 slverr\n"
  .section .tcm, "aw"
  .set n, 1
  .rept 64
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 5)
  .set n, n + 1
  .endr
