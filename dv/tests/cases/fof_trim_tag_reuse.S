# classes: int,mem,fof,pmp,mask
# a fault-only-first load trims vl at element 5 of 64 in user mode under PMP, so the window drops
# its last ops; a mask load that later takes the same window tag must still complete
#include "tb.inc"

.macro trial fill
  li t0, 64
  vsetvli x0, t0, e64, m8, tu, ma
  li s0, TCM + 0x3fd8
  vle64ff.v v8, (s0)
  csrr a0, vl
  .rept \fill
  vadd.vi v16, v16, 1
  .endr
  vlm.v v1, (s1)
  vle64.v v24, (s1)
  addi s1, s1, 8
.endm

  tb_start
  li t0, ((TCM + 0x4000) >> 2) | 0x1ff
  csrw pmpaddr0, t0
  li t0, -1
  csrw pmpaddr7, t0
  li t0, 0x1f00000000000018
  csrw pmpcfg0, t0
  li t0, 0x1800
  csrc mstatus, t0
  la t0, user
  csrw mepc, t0
  mret
user:
  li s1, TCM + 0x1000

  # every distance from the trimmed load to the mask load, so one of them reuses its tag
  .set n, 0
  .rept 18
  trial n
  .set n, n + 1
  .endr

  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tcm, "aw"
  .set n, 1
  .rept 2048
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 5)
  .set n, n + 1
  .endr
