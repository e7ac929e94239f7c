# classes: int,mem,ecc,seg,stride
# stores whose elements reach a word with a double-bit error over several beats: a word that
# they leave partial faults at its first element once nothing more of the store can merge into
# it (the store ends, or the next element goes to another word), and the handler clears the
# double-bit error and resumes; a word they cover whole is replaced without a fault
#include "tb.inc"
  tb_start
  li t0, 12
  vsetvli x0, t0, e8, m1, tu, mu
  vid.v v16
  vadd.vi v17, v16, 8

  # three two-byte segments, one a beat, leave bytes 6 and 7 of the word
  li s1, TCM + 0x8900
  li t1, TB_CTRL
  sd s1, 0(t1)
  vsetivli x0, 3, e8, m1, tu, mu
seg_end:
  vsseg2e8.v v16, (s1)

  # seven bytes by stride 1, two beats
  li s1, TCM + 0x8a00
  li t1, TB_CTRL
  sd s1, 0(t1)
  li a4, 1
  vsetivli x0, 7, e8, m1, tu, mu
stride_end:
  vsse8.v v16, (s1), a4

  # the word from byte 2 on, then the next segment goes to the next word
  li s1, TCM + 0x8c00
  li t1, TB_CTRL
  sd s1, 0(t1)
  addi s2, s1, 2
  vsetivli x0, 5, e8, m1, tu, mu
seg_next:
  vsseg2e8.v v16, (s2)

  # the first segment in the word before, the next four cover the word
  li s1, TCM + 0x8b00
  li t1, TB_CTRL
  sd s1, 0(t1)
  addi s2, s1, -2
  vsetivli x0, 5, e8, m1, tu, mu
  vsseg2e8.v v16, (s2)

  # a byte of the word, then an element outside the TCM, which waits for the word's write
  li s1, TCM + 0x8d00
  li t1, TB_CTRL
  sd s1, 0(t1)
  la s2, axi_bytes
  sub a4, s2, s1
  vsetivli x0, 2, e8, m1, tu, mu
axi_next:
  vsse8.v v16, (s1), a4

  la t0, fault_count
  ld t1, 0(t0)
  tb_expect t1, 4, 10
  li s1, TCM + 0x8b00
  ld t2, 0(s1)
  li t3, 0x0c040b030a020901
  tb_expect_reg t2, t3, 11
  tb_pass
  tb_handler
  .section .data
resume_table: .dword seg_end, stride_end, seg_next, axi_next, 0
axi_bytes: .dword 0
  .section .tcm, "aw"
  .rept 4096
  .dword 0x5555aaaa5555aaaa
  .endr
