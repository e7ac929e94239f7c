# classes: int,mem,pmp
# user-mode accesses to a page without permissions and to a read-only page; the faulting element is the
# last active one while every earlier element is masked off
#include "tb.inc"
  tb_start
  li t0, ((TCM + 0x4000) >> 2) | 0x1ff
  csrw pmpaddr0, t0
  li t0, ((TCM + 0x5000) >> 2) | 0x1ff
  csrw pmpaddr1, t0
  li t0, -1
  csrw pmpaddr7, t0
  li t0, 0x1f00000000001918
  csrw pmpcfg0, t0
  li t0, 0x1800
  csrc mstatus, t0
  la t0, user
  csrw mepc, t0
  mret
user:
  li s0, TCM + 0x3fc0
  vsetivli x0, 16, e64, m2, ta, mu
  la t1, masks
  vlm.v v0, (t1)
  vle64.v v4, (s0), v0.t
  addi t1, t1, 2
  vlm.v v0, (t1)
  vle64.v v4, (s0), v0.t
  vle64.v v6, (s0)
  li s1, TCM + 0x5000
  vle32.v v8, (s1)
  vse32.v v8, (s1)
  li s1, TCM + 0x4ff8
  vsetivli x0, 4, e32, m1, ta, ma
  vse32.v v8, (s1)
  tb_pass
  tb_handler
  .section .tcm, "aw"
masks:
  .byte 0x00, 0x80, 0x80, 0x00
  .section .data
resume_table: .dword 0
