# classes: int,mem,ecc
# scalar writes through the subordinate port to a word that holds a double-bit error: byte, halfword and
# word writes get SLVERR and are not performed, so a vector load still faults at that element, while a
# full-word write replaces the word and its check bits, so the load then reads it; a vector store that
# covers only part of such a word faults too, and one that covers it whole replaces it
#include "tb.inc"
  tb_start
  li s0, TCM + 0x3000
  li s1, TB_CTRL
  vsetivli x0, 8, e64, m1, ta, ma
  vle64.v v1, (s0)

  # partial scalar writes to word 1 are refused
  addi a0, s0, 8
  sd a0, 0(s1)
  li a1, 0x5a
  sb a1, 9(s0)
  sh a1, 12(s0)
  sw a1, 8(s0)
  vle64.v v2, (s0)
  tb_expect_fault 1, 5, 1, 1

  # a full scalar write replaces it
  li a2, 0x0123456789abcdef
  sd a2, 8(s0)
  vle64.v v3, (s0)
  ld a3, 8(s0)
  tb_expect_reg a2, a3, 2

  # the same on word 5 in another bank, from the vector side: a partial store faults, a full one replaces it
  addi a0, s0, 40
  sd a0, 0(s1)
  vsetivli x0, 4, e16, m1, ta, ma
  addi a7, s0, 42
  vse16.v v3, (a7)
  tb_expect_fault 2, 7, 0, 3
  vsetivli x0, 1, e64, m1, ta, ma
  addi a7, s0, 40
  vse64.v v3, (a7)
  ld a4, 40(s0)
  sb a1, 41(s0)
  vsetivli x0, 8, e64, m1, ta, ma
  vle64.v v4, (s0)

  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tcm, "aw"
  .set n, 1
  .rept 2048
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 9)
  .set n, n + 1
  .endr
