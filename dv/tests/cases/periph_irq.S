# classes: int,mem,axi,axierr,ecc
# every IRQ_STATUS source that a program can raise, with IRQ_ENABLE changed around it; the harness compares
# o_irq_error with the status and enable at every status read
#include "tb.inc"
  tb_start
  vsetivli x0, 4, e64, m1, ta, ma

  # AXI_ERROR, which the reset enable leaves masked
  li s5, 0x80090000
  vle64.v v1, (s5)
  tb_expect_fault 1, 5, 0, 1
  apb_read s1, 0x00C
  tb_expect s1, 0x10, 2
  apb_write 0x010, 0x10
  apb_read s1, 0x00C
  apb_write 0x010, 0x3f
  apb_read s1, 0x00C
  apb_write 0x00C, 0x10
  apb_read s1, 0x00C
  tb_expect s1, 0, 3

  # ECC_CORRECTED from a single-bit error read by a vector load
  apb_write 0x010, 0x0
  li s6, TCM + 0x1000
  li t6, TB_CTRL + 0x08
  sd s6, 0(t6)
  vle64.v v2, (s6)
  apb_read s1, 0x00C
  tb_expect s1, 0x8, 4
  apb_write 0x010, 0x8
  apb_read s1, 0x00C
  apb_write 0x00C, 0x8
  apb_read s1, 0x00C
  tb_expect s1, 0, 5

  # ECC_UNCORRECTED from a double-bit error, then SUB_ERROR from a scalar read of the same word
  apb_write 0x010, 0x7
  li s7, TCM + 0x2000
  li t6, TB_CTRL + 0x00
  sd s7, 0(t6)
  vle64.v v3, (s7)
  tb_expect_fault 2, 5, 0, 6
  apb_read s1, 0x00C
  tb_expect s1, 0x4, 7
  ld s2, 0(s7)
  tb_expect_fault 3, 5, 0, 8
  apb_read s1, 0x00C
  tb_expect_bits s1, 0x24, 0x24, 9
  apb_write 0x010, 0x20
  apb_read s1, 0x00C
  apb_write 0x00C, 0x4
  apb_read s1, 0x00C
  tb_expect_bits s1, 0x24, 0x20, 10
  apb_write 0x00C, 0x20
  apb_read s1, 0x00C
  tb_expect s1, 0, 11
  li t6, TB_CTRL + 0x10
  sd x0, 0(t6)

  # AXI_ERROR from DECERR on a store, enabled
  apb_write 0x010, 0x3f
  li s8, 0x80091000
  vse64.v v1, (s8)
  tb_expect_fault 4, 7, 0, 12
  apb_read s1, 0x00C
  tb_expect s1, 0x10, 13
  apb_write 0x010, 0x2f
  apb_read s1, 0x00C
  apb_write 0x010, 0x7
  apb_write 0x00C, 0x3f
  apb_read s1, 0x00C
  tb_expect s1, 0, 14
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "region 0x80090000 0x1000 slverr\n"
  .ascii "region 0x80091000 0x1000 decerr\n"
  .ascii "traffic 0\n"
