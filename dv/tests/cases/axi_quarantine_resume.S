# classes: int,mem,stride,axi,axierr
# An access refused in a quarantine left by abandoned reads is resumed by the handler once the quarantine
# has ended, and then completes without a fault: a unit-stride load and store and a strided load and store,
# each refused at element 0 once. Refusals leave no mark on the next accesses of the port
#include "tb.inc"
  tb_start
  li s10, 472
  li s11, 64
  vsetvli x0, s11, e8, m4, ta, ma
  vid.v v16
  vadd.vi v16, v16, 3
  li s0, 0x90002020
  li s1, 0x90003000
  li s2, 0x90004000
  li s3, 64

  # the maker's fault is skipped and the refused access is resumed once
  vsetvli x0, s10, e8, m8, ta, ma
  vle8.v v8, (s0)
  vsetvli x0, s11, e8, m4, ta, ma
resume_load:
  vle8.v v24, (s1)
  vsetvli x0, s10, e8, m8, ta, ma
  vle8.v v8, (s0)
  vsetvli x0, s11, e8, m4, ta, ma
resume_store:
  vse8.v v16, (s2)
  vsetvli x0, s10, e8, m8, ta, ma
  vle8.v v8, (s0)
  vsetvli x0, s11, e8, m4, ta, ma
resume_strided_load:
  vlse8.v v28, (s1), s3
  vsetvli x0, s10, e8, m8, ta, ma
  vle8.v v8, (s0)
  vsetvli x0, s11, e8, m4, ta, ma
resume_strided_store:
  vsse8.v v16, (s2), s3
  fence

  # eight traps: four makers, four refusals, and no further fault
  la t0, fault_count
  ld t1, 0(t0)
  tb_check t1, 8, 10
  lbu a0, 0(s2)
  tb_check a0, 3, 11
  lbu a0, 63(s2)
  tb_check a0, 66, 12
  li t1, 0xfc0
  add t1, t1, s2
  lbu a0, 0(t1)
  tb_check a0, 66, 13
  tb_axi_count a0, 0x90003000, 0x68
  tb_check a0, 2, 14
  tb_finish
  tb_handler
  .section .data
resume_table:
  .dword resume_load, resume_store, resume_strided_load, resume_strided_store, 0
  .section .tbcfg
  .ascii "eager\n"
  .ascii "core fault_dump 0\n"
  .ascii "latency 30 30\n"
  .ascii "stalls 1 1\n"
  .ascii "region 0x90002020 0x10 slverr\n"
  .ascii "latency_range 0x900020a0 0x160 65 65\n"
