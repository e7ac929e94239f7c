# classes: int,mem,illegal,misalign,pmp,ecc
# the fault log read back after each kind of synchronous fault: cause and source in FLOG_INFO, the
# faulting element in FLOG_ELEM and tval in FLOG_ADDR; each read clears the log for the next fault
#include "tb.inc"
  tb_start
  apb_write 0x020, 1

  # locked no-access 4 KiB page at TCM + 0xa000, applied in machine mode
  li s8, ((TCM + 0xa000) >> 2) | 0x1ff
  csrw pmpaddr0, s8
  li s8, 0x98
  csrw pmpcfg0, s8

  li s0, TCM + 0x8000
  vsetivli x0, 8, e64, m1, ta, ma
  vid.v v1
  vse64.v v1, (s0)

  # illegal instruction: a register group of two that starts at an odd register
  vsetivli x0, 4, e64, m2, ta, ma
illegal:
  vadd.vv v1, v2, v4
  tb_expect_fault 1, 2, 0, 10
  la s1, illegal
  lwu s1, 0(s1)
  apb_read t3, 0x020
  tb_expect t3, 0x121, 11
  apb_read t3, 0x028
  tb_expect_reg t3, s1, 12
  apb_write 0x020, 1

  # misaligned load and store at element 0
  vsetivli x0, 4, e32, m1, ta, ma
  addi s1, s0, 0x102
  vle32.v v3, (s1)
  tb_expect_fault 2, 4, 0, 20
  tb_expect_flog 0x241, 0, TCM + 0x8102, 21
  vse32.v v1, (s1)
  tb_expect_fault 3, 6, 0, 22
  tb_expect_flog 0x261, 0, TCM + 0x8102, 23

  # PMP: elements 0 to 3 below the locked page, element 4 the first inside it
  vsetivli x0, 8, e64, m1, ta, ma
  li s1, TCM + 0x9fe0
  vle64.v v4, (s1)
  tb_expect_fault 4, 5, 4, 30
  tb_expect_flog 0x351, 4, TCM + 0xa000, 31
  vse64.v v1, (s1)
  tb_expect_fault 5, 7, 4, 32
  tb_expect_flog 0x371, 4, TCM + 0xa000, 33

  # address at or above 2^40
  li s1, 1 << 40
  addi s1, s1, 0x40
  vle64.v v5, (s1)
  tb_expect_fault 6, 5, 0, 40
  tb_expect_flog 0x451, 0, 0x40, 41
  apb_write 0x020, 1
  vse64.v v1, (s1)
  tb_expect_fault 7, 7, 0, 42
  apb_read t3, 0x020
  tb_expect t3, 0x471, 43
  apb_read t3, 0x024
  tb_expect t3, 0, 44
  apb_read t3, 0x02C
  tb_expect t3, 0x100, 45
  apb_write 0x020, 1

  # double-bit error in the word of element 5 of a load, and in the word under a 32-bit store
  li s1, TCM + 0x8028
  li s2, TB_CTRL
  sd s1, 0(s2)
  vle64.v v6, (s0)
  tb_expect_fault 8, 5, 5, 50
  tb_expect_flog 0x551, 5, TCM + 0x8028, 51
  li s2, TB_CTRL + 0x10
  sd x0, 0(s2)
  li s1, TCM + 0x8040
  li s2, TB_CTRL
  sd s1, 0(s2)
  vsetivli x0, 1, e32, m1, ta, ma
  addi s1, s0, 0x44
  vse32.v v1, (s1)
  tb_expect_fault 9, 7, 0, 52
  tb_expect_flog 0x571, 0, TCM + 0x8044, 53
  li s2, TB_CTRL + 0x10
  sd x0, 0(s2)

  # the log holds only the first fault since it was cleared
  vsetivli x0, 4, e32, m1, ta, ma
  addi s1, s0, 0x202
  vle32.v v7, (s1)
  li s1, 1 << 40
  vle32.v v7, (s1)
  tb_expect_fault 11, 5, 0, 60
  tb_expect_flog 0x241, 0, TCM + 0x8202, 61
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
