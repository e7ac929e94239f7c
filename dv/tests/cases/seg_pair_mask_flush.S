# classes: int,mem,ecc,seg,idx,stride,mask
# field pairs of masked segment loads, with masked-off and tail elements left undisturbed, masks
# that leave a group or a whole chunk without an active segment, and a segment load whose fault
# flushes a younger segment load that already holds a group in the hold buffer, and younger
# arithmetic
#include "tb.inc"

  .equ BASE, TCM + 0x6000

.macro inject addr
  li t0, \addr
  li t1, TB_CTRL
  sd t0, 0(t1)
.endm

.macro fill
  vsetvli t1, x0, e64, m8, ta, mu
  vmv.v.i v8, -1
.endm

  .pushsection .data.resume, "aw"
  .align 3
resume_table:
  .popsection

  tb_start
  li s0, BASE
  vsetivli x0, 8, e64, m1, tu, mu
  vid.v v16
  vsll.vi v16, v16, 7

  # masked indexed loads: every other segment, one segment per group, none in the second group
  fill
  vsetivli x0, 8, e64, m1, tu, mu
  li t0, 0x55
  vmv.s.x v0, t0
  vluxseg8ei64.v v8, (s0), v16, v0.t
  vadd.vv v24, v8, v15
  fill
  li t0, 0x21
  vsetivli x0, 8, e64, m1, tu, mu
  vmv.s.x v0, t0
  vluxseg6ei64.v v8, (s0), v16, v0.t
  vadd.vv v24, v9, v13
  fill
  li t0, 0x0e
  vsetivli x0, 8, e64, m1, tu, mu
  vmv.s.x v0, t0
  vluxseg8ei64.v v8, (s0), v16, v0.t
  vadd.vv v24, v10, v14

  # masked strided and unit-stride loads with a tail
  fill
  li t0, 0x5a5a5a5a
  vsetivli x0, 1, e64, m1, tu, mu
  vmv.s.x v0, t0
  li t0, 27
  vsetvli x0, t0, e16, m1, tu, mu
  li t1, 24
  vlsseg5e16.v v8, (s0), t1, v0.t
  vadd.vv v24, v8, v12
  fill
  li t0, 13
  vsetvli x0, t0, e32, m1, tu, mu
  vlseg8e32.v v8, (s0), v0.t
  vadd.vv v24, v8, v15

  # a faulting load flushes a younger segment load and the arithmetic behind it
  fill
  vsetivli x0, 8, e64, m1, tu, mu
  inject BASE + 5 * 128 + 16
1:
  vluxseg4ei64.v v8, (s0), v16
  vluxseg4ei64.v v12, (s0), v16
  vadd.vv v24, v12, v15
  vadd.vv v25, v9, v11
  tb_expect_fault 1, 5, 5, 10
  .pushsection .data.resume, "aw"
  .dword 1b
  .popsection

  # the same with the error on the first segment of the second group
  fill
  vsetivli x0, 8, e64, m1, tu, mu
  inject BASE + 4 * 128 + 24
2:
  vluxseg4ei64.v v8, (s0), v16
  vluxseg4ei64.v v12, (s0), v16
  vadd.vv v24, v12, v15
  tb_expect_fault 2, 5, 4, 11
  .pushsection .data.resume, "aw"
  .dword 2b
  .popsection

  tb_pass
  tb_handler
  .pushsection .data.resume, "aw"
  .dword 0
  .popsection
  .section .tcm, "aw"
  .space 0x6000
  .set n, 1
  .rept 1024
  .dword (n * 0x0123456789abcdef) ^ (n << 3)
  .set n, n + 1
  .endr
