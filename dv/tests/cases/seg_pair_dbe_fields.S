# classes: int,mem,ecc,seg,idx
# harness: +aly_fault_bound
# an eight-field indexed segment load of two groups, with a double-bit error on each field of the
# second group in turn: first in the group's first segment, where the pair beside the failing
# field is cut, then in its second segment, where every field of the group is written in pairs
# before the fault; each fault is reported within its bound and the load resumes from vstart
#include "tb.inc"

  .equ BASE, TCM + 0x6000

.macro inject addr
  li t0, \addr
  li t1, TB_CTRL
  sd t0, 0(t1)
.endm

# double-bit error on field \f of segment \k, then the load from its vstart after the handler
.macro dbe_field k, f, count, code
  vsetvli t1, x0, e64, m8, ta, mu
  vmv.v.i v8, -1
  vsetivli x0, 8, e64, m1, tu, mu
  inject BASE + \k * 128 + \f * 8
1:
  vluxseg8ei64.v v8, (s0), v16
  vadd.vv v24, v8, v15
  tb_expect_fault \count, 5, \k, \code
  .pushsection .data.resume, "aw"
  .dword 1b
  .popsection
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

  dbe_field 4, 0, 1, 10
  dbe_field 4, 1, 2, 11
  dbe_field 4, 2, 3, 12
  dbe_field 4, 3, 4, 13
  dbe_field 4, 4, 5, 14
  dbe_field 4, 5, 6, 15
  dbe_field 4, 6, 7, 16
  dbe_field 4, 7, 8, 17
  dbe_field 5, 0, 9, 18
  dbe_field 5, 1, 10, 19
  dbe_field 5, 2, 11, 20
  dbe_field 5, 3, 12, 21
  dbe_field 5, 4, 13, 22
  dbe_field 5, 5, 14, 23
  dbe_field 5, 6, 15, 24
  dbe_field 5, 7, 16, 25

  tb_pass
  tb_handler
  .pushsection .data.resume, "aw"
  .dword 0
  .popsection
  .section .tcm, "aw"
  .space 0x6000
  .set n, 1
  .rept 1024
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 7)
  .set n, n + 1
  .endr
