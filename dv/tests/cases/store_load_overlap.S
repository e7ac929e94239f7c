# classes: int,mem,mul,mask
# stores followed at once by loads that overlap them in part, in whole, at another EEW or not at all,
# narrow stores into shared words, and a store whose data comes from a slow divide
#include "tb.inc"
  tb_start
  li s0, TCM
  li s1, TCM + 0x8000
  vsetvli s8, x0, e64, m8, tu, mu
  vle64.v v8, (s0)
  addi s9, s0, 512
  vle64.v v16, (s9)

  # whole, partial and disjoint overlap at lmul 8
  vse64.v v8, (s1)
  vle64.v v24, (s1)
  addi s9, s1, 8
  vle64.v v0, (s9)
  addi s9, s1, 1024
  vle64.v v0, (s9)
  vse64.v v16, (s9)
  vle32.v v24, (s9)

  # narrow stores that share words, then a wide load of those words
  vsetivli x0, 16, e8, m1, tu, mu
  addi s9, s1, 1536
  vse8.v v8, (s9)
  addi s10, s9, 3
  vse8.v v16, (s10)
  vsetivli x0, 8, e16, m1, tu, mu
  addi s10, s9, 9
  addi s10, s10, 1
  vse16.v v8, (s10)
  vsetivli x0, 4, e64, m1, tu, mu
  vle64.v v1, (s9)

  # store data from a divide, then a load of the same bytes and a store over them
  vsetivli x0, 16, e32, m2, tu, mu
  vdiv.vv v2, v8, v16
  addi s9, s1, 1600
  vse32.v v2, (s9)
  vle16.v v4, (s9)
  vse8.v v4, (s9)
  vle32.v v6, (s9)

  # a masked store, then an unmasked load of the words it skipped
  vmsgt.vi v0, v8, 0
  addi s9, s1, 1700
  vse32.v v16, (s9), v0.t
  vle32.v v10, (s9)
  vle32.v v12, (s9), v0.t

  # store, load, store, load on one word at every eew
  addi s9, s1, 1800
  .irp w, 8, 16, 32, 64
  vsetivli x0, 1, e\w, m1, tu, mu
  vse\w\().v v16, (s9)
  vle\w\().v v14, (s9)
  vadd.vi v14, v14, 1
  vse\w\().v v14, (s9)
  vle64.v v15, (s9)
  .endr

  # a long chain through memory
  vsetvli s8, x0, e32, m4, tu, mu
  addi s9, s1, 2000
  vse32.v v8, (s9)
  vle32.v v20, (s9)
  vadd.vi v20, v20, 7
  vse32.v v20, (s9)
  vle32.v v24, (s9)
  vmul.vv v24, v24, v20
  vse32.v v24, (s9)
  vle32.v v28, (s9)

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
