# classes: int,mem,ecc,seg,idx,axi
# harness: +aly_fault_bound
# the worst fault report of a segment load: an older AXI store, answered after 80 cycles, keeps the
# write barrier closed while both eight-field groups of an indexed segment load return, so all
# sixteen field EGs wait in the hold buffer; the second group has a double-bit error in its second
# segment, so every field EG of that group still holds an earlier segment and is written before the
# fault is reported
#include "tb.inc"

  .equ BASE, TCM + 0x6000
  .equ DEVICE, 0x800B0000

.macro inject addr
  li t0, \addr
  li t1, TB_CTRL
  sd t0, 0(t1)
.endm

# store of \vl elements to the device, then the load with its error on field \f
.macro worst vl, f, count, code
  vsetvli t1, x0, e64, m8, ta, mu
  vmv.v.i v8, -1
  inject BASE + 5 * 128 + \f * 8
  li t0, \vl
  vsetvli x0, t0, e64, m8, ta, mu
  vse64.v v24, (s5)
  vsetivli x0, 8, e64, m1, tu, mu
1:
  vluxseg8ei64.v v8, (s0), v16
  vadd.vv v20, v9, v14
  tb_expect_fault \count, 5, 5, \code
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
  li s5, DEVICE
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, mu
  vid.v v24
  vsetivli x0, 8, e64, m1, tu, mu
  vid.v v16
  vsll.vi v16, v16, 7

  worst 8, 7, 1, 10
  worst 8, 0, 2, 11
  worst 4, 3, 3, 12
  worst 2, 7, 4, 13

  tb_pass
  tb_handler
  .pushsection .data.resume, "aw"
  .dword 0
  .popsection
  .section .tbcfg
  .ascii "latency 80 80\n"
  .section .tcm, "aw"
  .space 0x6000
  .set n, 1
  .rept 1024
  .dword (n * 0x0123456789abcdef) ^ (n << 3)
  .set n, n + 1
  .endr
