# classes: int,mem,mul
# a fence in the cycle after a vector store's issue handshake, with the store behind a long divide
# and behind a masked divide at LMUL 8, then scalar reads of the stored words through the
# subordinate port
#include "tb.inc"
  tb_start
  li s0, TCM
  li s1, TCM + 0x9000
  vsetvli s8, x0, e64, m8, tu, mu
  vle64.v v8, (s0)
  vdiv.vv v16, v8, v8
  vse64.v v16, (s1)
  fence
  ld a0, 0(s1)
  ld a1, 504(s1)

  li s2, 8
1:
  vmsgt.vi v0, v8, 0
  vdivu.vx v24, v8, s2, v0.t
  vse64.v v24, (s1), v0.t
  fence
  ld a0, 8(s1)
  ld a1, 496(s1)
  addi s1, s1, 512
  addi s2, s2, -1
  bnez s2, 1b

  # a narrow store, fence, then a scalar write to the same word and a vector read back
  vsetivli x0, 3, e8, m1, tu, mu
  vse8.v v8, (s1)
  fence
  lbu a2, 2(s1)
  sb a2, 3(s1)
  vsetivli x0, 1, e64, m1, tu, mu
  vle64.v v1, (s1)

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
