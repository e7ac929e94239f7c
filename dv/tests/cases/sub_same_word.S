# classes: int,mem
# scalar accesses through the subordinate port to the words that vector stores and loads use:
# disjoint bytes of one word written by both sides without a fence are all kept, a fenced scalar
# read sees the vector store, and a vector load after a scalar store sees the scalar bytes
#include "tb.inc"
  tb_start
  li s0, TCM
  li s1, TCM + 0x8000
  vsetvli s8, x0, e8, m8, tu, mu
  vle8.v v8, (s0)

  # vector bytes 0 to 3, then scalar byte 7 of the same word, in every bank and slot offset
  li s2, 64
  mv s3, s1
  li s11, 0xa5
1:
  vsetivli x0, 4, e8, mf8, tu, mu
  vse8.v v8, (s3)
  sb s11, 7(s3)
  vsetivli x0, 2, e16, mf4, tu, mu
  addi s9, s3, 8
  vse16.v v9, (s9)
  sh s11, 4(s9)
  addi s11, s11, 3
  addi s3, s3, 40
  addi s2, s2, -1
  bnez s2, 1b

  # scalar bytes first, then vector bytes of the same word
  li s2, 64
  li s3, TCM + 0x9000
2:
  sw s11, 4(s3)
  vsetivli x0, 4, e8, mf8, tu, mu
  vse8.v v10, (s3)
  sb s11, 5(s3)
  vsetivli x0, 1, e32, mf2, tu, mu
  addi s9, s3, 8
  vse32.v v11, (s9)
  sw s11, 4(s9)
  addi s11, s11, 5
  addi s3, s3, 24
  addi s2, s2, -1
  bnez s2, 2b

  # fenced scalar reads of a vector store
  li s3, TCM + 0xa000
  vsetvli s8, x0, e64, m8, tu, mu
  vadd.vi v16, v8, 3
  vse64.v v16, (s3)
  fence
  ld a0, 0(s3)
  ld a1, 256(s3)
  lw a2, 508(s3)
  lbu a3, 511(s3)

  # scalar stores, then vector loads of the same words
  sd a0, 8(s3)
  sh a1, 16(s3)
  sb a2, 31(s3)
  vsetivli x0, 8, e64, m1, tu, mu
  vle64.v v1, (s3)
  vsetivli x0, 16, e16, m1, tu, mu
  vle16.v v2, (s3)

  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tcm, "aw"
  .set n, 1
  .rept 512
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 7)
  .set n, n + 1
  .endr
