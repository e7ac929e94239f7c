# classes: int,mem,mul,seg,illegal
# register-group overlaps, misaligned groups, EMUL and EEW limits and reserved encodings trap with
# cause 2, while the legal overlaps next to them run; the encodings the assembler refuses are words
#include "tb.inc"
  tb_start
  li s0, TCM
  li a0, TCM + 0x400
  vsetvli s8, x0, e16, m8, tu, mu
  vle16.v v0, (s0)
  vle16.v v8, (s0)
  vle16.v v16, (s0)
  vle16.v v24, (s0)

  # widening at lmul 2
  vsetvli s8, x0, e16, m2, tu, mu
  .word 0xc6442257  # vwadd.vv v4, v4, v8
  .word 0xc6822257  # vwadd.vv v4, v8, v4
  .word 0xc6642257  # vwadd.vv v4, v6, v8 (legal)
  vwadd.wv v12, v12, v8
  .word 0xd6642257  # vwadd.wv v4, v6, v8
  .word 0x4a432257  # vzext.vf2 v4, v4
  .word 0x4a532257  # vzext.vf2 v4, v5 (legal)

  # narrowing at lmul 2
  .word 0xb2440357  # vnsrl.wv v6, v4, v8
  .word 0xb2440257  # vnsrl.wv v4, v4, v8 (legal)

  # v0 as mask and destination
  .word 0x00220057  # vadd.vv v0, v2, v4, v0.t
  .word 0x40220057  # vadc.vvm v0, v2, v4, v0
  .word 0x5c220057  # vmerge.vvm v0, v2, v4, v0
  vmseq.vv v0, v2, v4, v0.t
  vmadc.vvm v1, v2, v4, v0

  # mask destination over a source group
  .word 0x622201d7  # vmseq.vv v3, v2, v4
  vmseq.vv v2, v2, v4

  # misaligned groups
  .word 0x022201d7  # vadd.vv v3, v2, v4
  .word 0x9e40b1d7  # vmv2r.v v3, v4
  .word 0x22856187  # vl2re32.v v3, (a0)

  # reserved encodings
  .word 0x0e430157  # vrsub.vv v2, v4, v6
  .word 0x0a40b157  # vsub.vi v2, v4, 1
  .word 0xa2432157  # opmvv funct6 101000
  .word 0x12056207  # vle32.v v4, (a0) with mew = 1
  .word 0x42856207  # vl3re32.v v4, (a0)

  # segment groups past eight registers or past v31
  vsetvli s8, x0, e32, m4, tu, mu
  .word 0x62056207  # vlseg4e32.v v4, (a0)
  vsetvli s8, x0, e32, m2, tu, mu
  .word 0x22056f07  # vlseg2e32.v v30, (a0)
  vlseg4e32.v v20, (a0)

  # fractional sources never overlap a wider destination
  vsetvli s8, x0, e16, mf2, tu, mu
  .word 0xc61120d7  # vwadd.vv v1, v1, v2
  .word 0xc611a157  # vwadd.vv v2, v1, v3 (legal)

  # eew and emul limits
  vsetvli s8, x0, e32, m1, tu, mu
  .word 0x4a212257  # vzext.vf8 v4, v2
  vsetvli s8, x0, e8, m1, tu, mu
  vzext.vf2 v5, v6
  vsetvli s8, x0, e16, m8, tu, mu
  .word 0xef0c2457  # vwmul.vv v8, v16, v24
  vsetvli s8, x0, e64, m1, tu, mu
  vwaddu.vv v10, v11, v12
  vnsra.wi v10, v12, 1
  vsetvli s8, x0, e64, m2, tu, mu
  vadd.vv v10, v12, v14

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
