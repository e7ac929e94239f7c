# classes: int,mem
# back-to-back stores that write the same TCM words: partial words of a vse8.v followed by partial
# and full words of the next stores, whose words wait behind the held words of the store before
# them and never merge with them. Memory ends with each later store's bytes over the earlier ones
#include "tb.inc"
  tb_start
  li s0, TCM
  li a1, 64
  vsetvli x0, a1, e8, m1, ta, mu
  vle8.v v8, (s0)
  vadd.vi v9, v8, 1
  vadd.vi v10, v8, 2
  vsetvli x0, a1, e64, m8, ta, mu
  vle64.v v16, (s0)

  # bank 3 word 0x5018: bytes 1 to 6, then 2 to 3, then the whole word, then byte 0 and byte 7
  li s1, TCM + 0x5019
  li a2, 6
  vsetvli x0, a2, e8, m1, ta, mu
  vse8.v v8, (s1)
  li s2, TCM + 0x501a
  li a3, 2
  vsetvli x0, a3, e8, m1, ta, mu
  vse8.v v9, (s2)
  li s3, TCM + 0x5018
  li a4, 1
  vsetvli x0, a4, e64, m1, ta, mu
  vse64.v v16, (s3)
  vsetvli x0, a4, e8, m1, ta, mu
  vse8.v v10, (s3)
  li s4, TCM + 0x501f
  vse8.v v9, (s4)

  # runs over many words: unaligned vse8.v, then vse16.v one byte on, then vse64.v over both
  li s1, TCM + 0x6003
  li a2, 61
  vsetvli x0, a2, e8, m1, ta, mu
  vse8.v v8, (s1)
  li s2, TCM + 0x6000
  li a3, 32
  vsetvli x0, a3, e16, m1, ta, mu
  vse16.v v10, (s2)
  li a4, 8
  vsetvli x0, a4, e64, m1, ta, mu
  vse64.v v17, (s2)
  vsetvli x0, a2, e8, m1, ta, mu
  vse8.v v9, (s1)

  vsetvli x0, a1, e8, m1, ta, mu
  li s1, TCM + 0x5000
  vle8.v v24, (s1)
  li s1, TCM + 0x6000
  vle8.v v25, (s1)
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tcm, "aw"
  .set n, 1
  .rept 64
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 7)
  .set n, n + 1
  .endr
