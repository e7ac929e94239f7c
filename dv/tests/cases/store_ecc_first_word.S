# classes: int,mem,mul,ecc
# a vse32 with vl = 7 that starts at byte 4 of a bank-0 word holding a double-bit error faults with
# vstart = 0 and leaves the words in banks 1 to 3 unchanged; after the handler clears the error the
# resumed store writes each element once
#include "tb.inc"
  tb_start
  li s1, TCM + 0x8000
  li s8, 0x0102030405060708
  vsetivli x0, 8, e64, m1, tu, mu
  vmv.v.x v1, s8
  vse64.v v1, (s1)
  fence
  li s8, TCM + 0x8000
  li s9, TB_CTRL
  sd s8, 0(s9)
  li s8, 0x11
  vsetivli x0, 16, e32, m1, tu, mu
  vmv.v.x v2, s8
  vadd.vv v2, v2, v1
  vsetivli x0, 7, e32, m1, tu, mu
  addi s9, s1, 4
store:
  vse32.v v2, (s9)
  vle32.v v3, (s9)

  # the same behind a slow divide that produces the store data
  csrr a0, vl
  li s8, TCM + 0x8040
  li s9, TB_CTRL
  sd s8, 0(s9)
  vsetivli x0, 16, e32, m1, tu, mu
  vdivu.vv v4, v2, v1
  vsetivli x0, 7, e32, m1, tu, mu
  addi s9, s1, 0x44
again:
  vse32.v v4, (s9)
  vle32.v v5, (s9)

  tb_pass
  tb_handler
  .section .data
resume_table: .dword store, again, 0
