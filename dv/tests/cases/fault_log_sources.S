# classes: int,mem,idx,illegal,misalign,pmp,mask
# spike: no
# the fault log after each kind of fault that has a single source: an illegal instruction, a misaligned
# load and store element, a load and a store element in a locked PMP region and at or above 2^40;
# every fault is logged with its cause, source, element and tval once the log has been cleared
#include "tb.inc"

# the handler uses t0 to t4, so a stride is set again after each fault

# log after the last fault: INFO, ELEM and tval bits 31:0 and 63:32, then cleared
  .macro expect_log info, elem, addr_lo, addr_hi, code
  apb_read s1, 0x020
  tb_check s1, \info, \code
  apb_read s1, 0x024
  tb_check s1, \elem, \code + 1
  apb_read s1, 0x028
  tb_check s1, \addr_lo, \code + 2
  apb_read s1, 0x02C
  tb_check s1, \addr_hi, \code + 3
  apb_write 0x020, 1
  .endm

  tb_start
  apb_write 0x020, 1
  li s0, TCM + 0x8000
  vsetivli x0, 8, e64, m1, ta, mu
  vid.v v8
  vse64.v v8, (s0)

  # illegal: a register group at LMUL 2 that starts on an odd register
  vsetivli x0, 8, e64, m2, ta, mu
illegal:
  vadd.vv v2, v4, v3
  tb_expect_fault 1, 2, 0, 10
  la s2, illegal
  lwu s3, 0(s2)
  apb_read s1, 0x020
  tb_check s1, 0x121, 11
  apb_read s1, 0x028
  tb_expect_reg s1, s3, 12
  apb_write 0x020, 1

  # misaligned element 2 of an indexed load and an indexed store
  vsetivli x0, 4, e64, m1, ta, mu
  la s2, offsets
  vle64.v v12, (s2)
  vluxei64.v v13, (s0), v12
  tb_expect_fault 2, 4, 2, 13
  expect_log 0x241, 2, (TCM + 0x8014), 0, 20
  vsuxei64.v v8, (s0), v12
  tb_expect_fault 3, 6, 2, 14
  expect_log 0x261, 2, (TCM + 0x8014), 0, 30

  # at or above 2^40, the elements before it masked off
  li s4, 0x08
  vmv.s.x v0, s4
  li s5, (1 << 40) - 24
  vle64.v v14, (s5), v0.t
  tb_expect_fault 4, 5, 3, 15
  expect_log 0x451, 3, 0, 0x100, 40
  vse64.v v8, (s5), v0.t
  tb_expect_fault 5, 7, 3, 16
  expect_log 0x471, 3, 0, 0x100, 50

  # a locked region without permissions applies in machine mode, from element 1 of a strided access
  li s6, ((TCM + 0x4000) >> 2) | 0x1ff
  csrw pmpaddr0, s6
  li s6, 0x98
  csrw pmpcfg0, s6
  li s7, TCM + 0x3ff8
  li t0, 8
  vlse64.v v15, (s7), t0
  tb_expect_fault 6, 5, 1, 17
  expect_log 0x351, 1, (TCM + 0x4000), 0, 60
  li t0, 8
  vsse64.v v8, (s7), t0
  tb_expect_fault 7, 7, 1, 18
  expect_log 0x371, 1, (TCM + 0x4000), 0, 70

  # the log keeps the first fault until it is cleared
  vle64.v v14, (s5), v0.t
  li t0, 8
  vsse64.v v8, (s7), t0
  tb_expect_fault 9, 7, 1, 19
  expect_log 0x451, 3, 0, 0x100, 80
  tb_finish
  tb_handler
  .section .data
  .align 3
resume_table: .dword 0
offsets: .dword 0, 8, 0x14, 0x18
