# classes: int,mem,fof,ecc,misalign,mask
# fault-only-first loads: a double-bit error at element 0 traps, one at a later element trims vl
# without a trap, also with element 0 masked off, and younger instructions see the trimmed vl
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
  inject TCM + 0x6000
  inject TCM + 0x6128
  inject TCM + 0x6210

  # element 0 traps
  vsetivli x0, 16, e32, m1, tu, mu
  vle32ff.v v1, (s0)
  csrr a0, vl

  # element 10 of an e32 load trims vl to 10
  addi s9, s0, 0x100
  vsetivli x0, 16, e32, m1, tu, mu
  vle32ff.v v2, (s9)
  csrr a1, vl
  vadd.vi v3, v2, 1
  vse32.v v3, (s1)

  # element 0 masked off, the error at element 2
  li s8, 0xfffe
  vsetivli x0, 2, e8, m1, tu, mu
  vmv.v.x v0, s8
  addi s9, s0, 0x200
  li s8, 64
  vsetvli x0, s8, e64, m8, tu, mu
  vle64ff.v v8, (s9), v0.t
  csrr a2, vl
  vadd.vv v16, v8, v8
  addi s9, s1, 256
  vse64.v v16, (s9)

  # the error in a masked-off element does not trim
  vsetivli x0, 8, e8, m1, tu, mu
  vmv.v.i v0, -5
  vsetivli x0, 8, e64, m1, tu, mu
  addi s9, s0, 0x200
  vle64ff.v v4, (s9), v0.t
  csrr a3, vl

  # a misaligned element 0 traps
  addi s9, s0, 0x302
  vle16ff.v v5, (s9)
  vle32ff.v v5, (s9)
  csrr a4, vl

  # vl = 0 and vstart past the error
  vsetivli x0, 0, e32, m1, tu, mu
  vle32ff.v v6, (s0)
  vsetivli x0, 16, e32, m1, tu, mu
  addi s9, s0, 0x100
  csrwi vstart, 12
  vle32ff.v v7, (s9)
  csrr a5, vl

  # an e8 trim inside an eg at lmul 4
  li s8, 200
  vsetvli x0, s8, e8, m4, tu, mu
  addi s9, s0, 0x100
  vle8ff.v v12, (s9)
  csrr a6, vl
  li s9, TB_CTRL
  sd x0, 16(s9)

  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tcm, "aw"
  .set n, 1
  .rept 512
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 7)
  .set n, n + 1
  .endr
  .space 0x5000
  .set n, 1
  .rept 512
  .dword (n * 0x0123456789abcdef) ^ (n << 3)
  .set n, n + 1
  .endr
