# classes: int,mem,idx,seg,mask,misalign
# indexed segment loads, ordered and unordered: two to eight fields, index widths 8 to 64, data widths
# 8 to 64, LMUL 1 and 2, repeated indices, masked segments, a misaligned index at a later segment and
# a load resumed from vstart
#include "tb.inc"
  tb_start
  li s0, TCM
  la s1, indices
  vsetivli x0, 16, e8, m1, tu, mu
  li s2, 0x5a
  vmv.v.x v0, s2

  # index width 8, data width 64, two fields
  vsetivli x0, 8, e8, m1, tu, mu
  vle8.v v4, (s1)
  vsetivli x0, 8, e64, m1, tu, mu
  vluxseg2ei8.v v8, (s0), v4

  # index width 16, data width 32, three fields, ordered
  vsetivli x0, 16, e16, m1, tu, mu
  addi s3, s1, 16
  vle16.v v4, (s3)
  vsetivli x0, 16, e32, m1, tu, mu
  vloxseg3ei16.v v8, (s0), v4

  # index width 32, data width 16, four fields
  vsetivli x0, 16, e32, m2, tu, mu
  addi s3, s1, 48
  vle32.v v4, (s3)
  vsetivli x0, 16, e16, m1, tu, mu
  vluxseg4ei32.v v8, (s0), v4

  # index width 64, data width 8, eight fields, ordered and masked
  vsetivli x0, 16, e64, m8, tu, mu
  addi s3, s1, 112
  vle64.v v16, (s3)
  vsetivli x0, 16, e8, m1, tu, mu
  vloxseg8ei64.v v8, (s0), v16, v0.t

  # LMUL 2, three fields of two registers, and five masked fields
  vsetivli x0, 16, e16, m1, tu, mu
  addi s3, s1, 16
  vle16.v v4, (s3)
  vsetivli x0, 16, e64, m2, tu, mu
  vluxseg3ei16.v v10, (s0), v4
  vsetivli x0, 16, e32, m1, tu, mu
  vle8.v v4, (s1)
  vluxseg5ei8.v v10, (s0), v4, v0.t

  # a misaligned index at segment 5 faults there, then a resume from vstart 3
  vsetivli x0, 8, e8, m1, tu, mu
  addi s3, s1, 240
  vle8.v v5, (s3)
  vsetivli x0, 8, e32, m1, tu, mu
  vluxseg2ei8.v v12, (s0), v5
  tb_expect_fault 1, 4, 5, 10
  vsetivli x0, 8, e8, m1, tu, mu
  vle8.v v4, (s1)
  vsetivli x0, 8, e32, m1, tu, mu
  csrwi vstart, 3
  vluxseg2ei8.v v12, (s0), v4
  tb_pass
  tb_handler
  .section .data
  .align 3
resume_table: .dword 0
indices:
  .byte 0x00, 0x40, 0x08, 0x40, 0xb8, 0x10, 0x00, 0x88, 0x18, 0x20, 0xc0, 0x48, 0x30, 0x38, 0x08, 0x60
  .half 0x0700, 0x0010, 0x0010, 0x03f0, 0x0000, 0x0128, 0x0660, 0x0040, 0x0008, 0x0010, 0x06f0, 0x0200, 0x0100, 0x0018, 0x0020, 0x0010
  .word 0x0000, 0x0604, 0x0020, 0x0024, 0x0022, 0x0022, 0x0400, 0x06f8, 0x0010, 0x0018, 0x0346, 0x0090, 0x0020, 0x0502, 0x0000, 0x01fe
  .dword 0x07f8, 0x0000, 0x0101, 0x0101, 0x0333, 0x0020, 0x06ff, 0x0005, 0x0040, 0x0041, 0x0042, 0x0043, 0x0200, 0x0000, 0x0007, 0x0100
  .byte 0x00, 0x08, 0x10, 0x18, 0x20, 0x26, 0x28, 0x30
  .section .tcm, "aw"
  .set value, 0x0123456789abcdef
  .rept 256
  .dword value
  .set value, (value + 0x0f1e2d3c4b5a6978) & 0xffffffffffffffff
  .endr
