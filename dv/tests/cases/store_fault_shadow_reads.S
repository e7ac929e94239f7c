# classes: int,mem,ecc
# scalar reads through the subordinate port, issued while a narrow vector store is in flight, of the
# words its later elements would write; element 0 faults on a double-bit error, so no read may
# return a byte of a later element, before or after the fault
#include "tb.inc"
  tb_start
  li s1, TCM + 0x8000
  li s8, 0x7766554433221100
  vsetivli x0, 16, e64, m2, tu, mu
  vmv.v.x v2, s8
  li s2, 16
  mv s3, s1
1:
  li s8, TB_CTRL
  sd s3, 0(s8)
  vsetivli x0, 29, e16, m1, tu, mu
  addi s9, s3, 6
  vse16.v v2, (s9)
  ld a0, 8(s3)
  ld a1, 16(s3)
  ld a2, 24(s3)
  ld a3, 32(s3)
  ld a4, 40(s3)
  ld a5, 48(s3)
  ld a6, 56(s3)
  ld a7, 8(s3)
  addi s3, s3, 64
  addi s2, s2, -1
  bnez s2, 1b
  fence
  li s8, TB_CTRL
  sd x0, 16(s8)

  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
