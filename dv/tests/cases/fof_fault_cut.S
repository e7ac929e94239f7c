# classes: int,mem,ecc,fof,axi,axierr
# spike: no
# fault-only-first loads that fail while reads of later elements are still out. In TCM a
# double-bit error on element 0 traps within the report bound and one on element 20 trims vl to
# 20. On AXI, behind a slow target, SLVERR on element 0 traps and SLVERR on the beat that holds
# elements 2 and 3 trims vl to 2. Elements at or after the fault are never written, the register
# checks and the model compare that
#include "tb.inc"
  tb_start
  li s0, TCM + 0xC000
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  vid.v v8
  vadd.vi v8, v8, 5
  vse64.v v8, (s0)
  fence
  vmv.v.i v16, 0

  # TCM element 0 bad: traps
  li t5, TCM + 0xC000
  li t6, TB_CTRL
  sd t5, 0(t6)
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  vle64ff.v v16, (s0)
  tb_expect_fault 1, 5, 0, 10
  li t6, TB_CTRL + 0x10
  sd x0, 0(t6)
  vmv.x.s a0, v16
  tb_expect a0, 0, 11

  # TCM element 20 bad: trims
  li t5, TCM + 0xC000 + 160
  li t6, TB_CTRL
  sd t5, 0(t6)
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  vle64ff.v v16, (s0)
  csrr a0, vl
  tb_expect a0, 20, 12
  tb_expect_fault 1, 5, 0, 13
  li t6, TB_CTRL + 0x10
  sd x0, 0(t6)
  vslidedown.vi v24, v16, 19
  vmv.x.s a0, v24
  tb_expect a0, 24, 14
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  vslidedown.vi v24, v16, 20
  vmv.x.s a0, v24
  tb_expect a0, 0, 15

  # AXI element 0 fails while the later bursts are out: traps
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  vmv.v.i v16, 0
  li s1, 0x801b0000
  vle64ff.v v16, (s1)
  tb_expect_fault 2, 5, 0, 20
  tb_wait_quarantine 1000, 21
  vmv.x.s a0, v16
  tb_expect a0, 0, 22

  # AXI elements 2 and 3 share a failing beat: trims to 2
  li s1, 0x801c0000
  vle64ff.v v16, (s1)
  csrr a0, vl
  tb_expect a0, 2, 23
  tb_expect_fault 2, 5, 0, 24
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "axi_fault_latency\n"
  .ascii "tcm_fault_latency\n"
  .ascii "latency 40 60\n"
  .ascii "region 0x801b0000 0x10 slverr\n"
  .ascii "region 0x801c0010 0x10 slverr\n"
