# classes: int,mem,ecc,seg,idx,mask
# harness: +aly_fault_bound
# an eight-field indexed segment load whose two groups are both in the hold buffer when a
# double-bit error comes back on the second group, first on its field 0 word and then on its
# field 7 word; the fault is reported within its bound and the load resumes from vstart
#include "tb.inc"

.macro inject addr, offset
  csrr a0, vl
  li s8, \addr
  li s9, TB_CTRL
  sd s8, \offset(s9)
.endm

  tb_start
  li s0, TCM + 0x6000

  # segments 0 and 4 active, one per group of four at index EEW 64
  vsetivli x0, 8, e64, m1, tu, mu
  vid.v v16
  vsll.vi v16, v16, 7
  li t0, 0x11
  vmv.v.x v0, t0

  inject TCM + 0x6200, 0
seg_first:
  vluxseg8ei64.v v8, (s0), v16, v0.t
  vadd.vv v24, v8, v15

  inject TCM + 0x6238, 0
seg_last:
  vluxseg8ei64.v v8, (s0), v16, v0.t
  vadd.vv v25, v14, v15

  # every segment active, two groups of four segments
  inject TCM + 0x6280, 0
  vsetivli x0, 8, e64, m1, tu, mu
seg_full:
  vluxseg8ei64.v v8, (s0), v16
  vadd.vv v26, v9, v12

  tb_pass
  tb_handler
  .section .data
resume_table: .dword seg_first, seg_last, seg_full, 0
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
