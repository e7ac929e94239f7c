# classes: int,mem,idx,ecc
# an indexed load over its own index register faults at element 5 and resumes there with the
# indices it has not yet overwritten; unordered scatters whose element 0 hits a bad word leave
# element 1 out of memory, in another bank and in the same bank, and write each element once
#include "tb.inc"

.macro inject addr
  csrr a0, vl
  li s8, \addr
  li s9, TB_CTRL
  sd s8, 0(s9)
.endm

  tb_start
  li s0, TCM + 0x6000
  li s1, TCM + 0x8000

  # vluxei64 v8, (s0), v8 with the fault at element 5
  la s9, offsets
  vsetivli x0, 16, e64, m2, tu, mu
  vle64.v v8, (s9)
  inject TCM + 0x6000 + 0x128
gather:
  vluxei64.v v8, (s0), v8
  vadd.vi v10, v8, 1

  # scatter, element 1 in another bank
  la s9, offsets16
  vsetivli x0, 8, e16, m1, tu, mu
  vle16.v v2, (s9)
  vmv.v.i v3, 9
  inject TCM + 0x8100
scatter_banks:
  vsuxei16.v v3, (s1), v2

  # scatter, element 1 in the same bank
  la s9, offsets16 + 16
  vle16.v v4, (s9)
  inject TCM + 0x8300
scatter_bank0:
  vsuxei16.v v3, (s1), v4

  tb_pass
  tb_handler
  .section .data
resume_table: .dword gather, scatter_banks, scatter_bank0, 0
  .align 6
offsets:
  .dword 0x40, 0x18, 0x300, 0x0, 0x88, 0x128, 0x10, 0x8
  .dword 0x200, 0x1f8, 0x60, 0x68, 0x70, 0x400, 0x7f8, 0x20
offsets16:
  .hword 0x102, 0x10a, 0x112, 0x13c, 0x140, 0x1fe, 0x104, 0x180
  .hword 0x302, 0x342, 0x382, 0x3c2, 0x304, 0x344, 0x306, 0x3c6
  .section .tcm, "aw"
  .space 0x6000
  .set n, 1
  .rept 512
  .dword (n * 0x0123456789abcdef) ^ (n << 3)
  .set n, n + 1
  .endr
