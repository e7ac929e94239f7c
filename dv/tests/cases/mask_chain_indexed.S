# classes: int,mem,ecc,idx,mask
# spike: no
# unordered and ordered indexed loads and stores with 16-bit offsets at SEW 8 to 64 and LMUL 1 whose
# mask is written by the instruction just before them: no active element in the first chunk, only the
# last chunk active, or one active element in the middle. Each traps on a double-bit error at an
# active element past the first chunk and is resumed from that vstart with the same mask
#include "tb.inc"
#include "mask_chain.inc"

  .macro indexed sew, order, index_lmul
  mask_case "vl\order\()xei16.v v8, (s2), v16, v0.t", \sew, m1, \index_lmul, 0, 1, (\sew * 10 + 1)
  mask_case "vs\order\()xei16.v v8, (s2), v16, v0.t", \sew, m1, \index_lmul, 0, 0, (\sew * 10 + 2)
  mask_case "vl\order\()xei16.v v8, (s2), v16, v0.t", \sew, m1, \index_lmul, 1, 1, (\sew * 10 + 3)
  mask_case "vs\order\()xei16.v v8, (s2), v16, v0.t", \sew, m1, \index_lmul, 1, 0, (\sew * 10 + 4)
  mask_case "vl\order\()xei16.v v8, (s2), v16, v0.t", \sew, m1, \index_lmul, 2, 1, (\sew * 10 + 5)
  mask_case "vs\order\()xei16.v v8, (s2), v16, v0.t", \sew, m1, \index_lmul, 2, 0, (\sew * 10 + 6)
  .endm

  tb_start
  mask_fill
  indexed 8, u, m2
  indexed 16, o, m1
  indexed 32, u, mf2
  indexed 64, o, mf4
  tb_finish
  tb_handler
  mask_tables
