# classes: int,mem
# spike: no
# two back-to-back narrow stores to one word, byte 0 and then byte 1, while the subordinate port writes
# bytes 2 to 7 of the same word, started when the vector side is granted the word and delayed by 0 to
# 7 cycles, so it lands while the word is held for the first store, for the second or between them.
# The bytes do not overlap, so every order gives the same word, and a write of a stale base by either
# store shows in the final compare
#include "tb.inc"
  .equ DMA_DATA, 0x1122334455667788
  tb_start
  li s0, TCM
  li s1, TCM + 0x5000
  vsetivli x0, 8, e64, m1, ta, mu
  vle64.v v8, (s0)
  vadd.vi v9, v8, 7
  li s8, TB_CTRL
  li t1, DMA_DATA
  sd t1, 0x28(s8)
  li s2, 0
  li s3, 8
1:
  # subordinate write of bytes 2 to 7, delay s2
  slli t1, s2, 48
  li t2, 0xfcull << 40
  or t1, t1, t2
  or t1, t1, s1
  sd t1, 0x30(s8)
  ld s4, 0x50(s8)
  vsetivli x0, 1, e8, m1, ta, mu
  vse8.v v8, (s1)
  addi s9, s1, 1
  vse8.v v9, (s9)
  # wait for the subordinate write
2:
  ld t1, 0x50(s8)
  beq t1, s4, 2b
  addi s1, s1, 72
  addi s2, s2, 1
  blt s2, s3, 1b

  # the same with a strided second store that writes byte 1 of that word and of the next four
  li s5, 8
  li s2, 0
3:
  slli t1, s2, 48
  li t2, 0xfcull << 40
  or t1, t1, t2
  or t1, t1, s1
  sd t1, 0x30(s8)
  ld s4, 0x50(s8)
  vsetivli x0, 1, e8, m1, ta, mu
  vse8.v v8, (s1)
  addi s9, s1, 1
  vsetivli x0, 5, e8, m1, ta, mu
  vsse8.v v9, (s9), s5
4:
  ld t1, 0x50(s8)
  beq t1, s4, 4b
  addi s1, s1, 72
  addi s2, s2, 1
  blt s2, s3, 3b

  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tcm, "aw"
  .set n, 1
  .rept 64
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 3)
  .set n, n + 1
  .endr
