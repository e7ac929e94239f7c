# classes: int,mem,idx,ecc
# the fault log after a double-bit error on a load element and on a partial store element: cause 5
# or 7 with source 5, the faulting element and its address; a full-word store over another such word
# replaces it and is not logged
#include "tb.inc"
  tb_start
  apb_write 0x020, 1
  li s0, TCM + 0x6000
  li s8, 0x0102030405060708
  vsetivli x0, 8, e64, m1, ta, mu
  vmv.v.x v1, s8
  vse64.v v1, (s0)
  fence
  li s9, TB_CTRL
  addi s8, s0, 0x18
  sd s8, 0(s9)
  addi s8, s0, 0x28
  sd s8, 0(s9)
  addi s8, s0, 0x30
  sd s8, 0(s9)

  # load: element 3 of a unit-stride load reads the word at 0x18
  vle64.v v2, (s0)
  tb_expect_fault 1, 5, 3, 10
  apb_read s1, 0x020
  tb_check s1, 0x551, 11
  apb_read s1, 0x024
  tb_check s1, 3, 12
  apb_read s1, 0x028
  tb_check s1, (TCM + 0x6018), 13
  apb_write 0x020, 1

  # partial store: element 2 of an indexed byte store writes a byte of the word at 0x28
  vsetivli x0, 4, e8, m1, ta, mu
  la s2, offsets
  vle8.v v3, (s2)
  vsuxei8.v v1, (s0), v3
  tb_expect_fault 2, 7, 2, 14
  apb_read s1, 0x020
  tb_check s1, 0x571, 15
  apb_read s1, 0x024
  tb_check s1, 2, 16
  apb_read s1, 0x028
  tb_check s1, (TCM + 0x602b), 17
  apb_write 0x020, 1

  # a full-word store replaces the word at 0x30, and the load after it reads clean data
  vsetivli x0, 1, e64, m1, ta, mu
  addi s3, s0, 0x30
  vse64.v v1, (s3)
  vle64.v v4, (s3)
  apb_read s1, 0x020
  tb_check s1, 0, 18
  vmv.x.s s4, v4
  tb_check s4, 0x0102030405060708, 19
  tb_finish
  tb_handler
  .section .data
  .align 3
resume_table: .dword 0
offsets: .byte 0x00, 0x09, 0x2b, 0x3f
