# classes: int,mem,ecc,stride,mask
# spike: no
# strided loads and stores at SEW 8 to 64 and LMUL 4 whose mask is written by the instruction just
# before them: no active element in the first chunk, only the last chunk active, or one active element
# in the middle. Each traps on a double-bit error at an active element past the first chunk and is
# resumed from that vstart with the same mask
#include "tb.inc"
#include "mask_chain.inc"

  .macro strided sew
  mask_case "vlse\sew\().v v8, (s2), s6, v0.t", \sew, m4, m1, 0, 1, (\sew * 10 + 1)
  mask_case "vsse\sew\().v v8, (s2), s6, v0.t", \sew, m4, m1, 0, 0, (\sew * 10 + 2)
  mask_case "vlse\sew\().v v8, (s2), s6, v0.t", \sew, m4, m1, 1, 1, (\sew * 10 + 3)
  mask_case "vsse\sew\().v v8, (s2), s6, v0.t", \sew, m4, m1, 1, 0, (\sew * 10 + 4)
  mask_case "vlse\sew\().v v8, (s2), s6, v0.t", \sew, m4, m1, 2, 1, (\sew * 10 + 5)
  mask_case "vsse\sew\().v v8, (s2), s6, v0.t", \sew, m4, m1, 2, 0, (\sew * 10 + 6)
  .endm

  tb_start
  mask_fill
  strided 8
  strided 16
  strided 32
  strided 64
  tb_finish
  tb_handler
  mask_tables
