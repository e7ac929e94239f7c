# classes: int,mem
# unit-stride loads and stores at every SEW, with tail and mask settings
#include "tb.inc"
  tb_start
  li s0, TCM
  li s1, TCM + 0x8000
  vsetivli x0, 16, e32, m1, ta, ma
  vle32.v v1, (s0)
  vadd.vi v2, v1, 5
  vse32.v v2, (s1)
  li t0, 100
  vsetvli a0, t0, e8, m2, tu, mu
  vle8.v v4, (s0)
  vmseq.vi v0, v4, 0
  vadd.vv v6, v4, v4, v0.t
  addi t1, s1, 64
  vse8.v v6, (t1)
  vsetvli a1, x0, e64, m8, ta, ma
  addi t1, s0, 512
  vle64.v v8, (t1)
  vxor.vv v16, v8, v8
  vsub.vx v16, v8, a1
  addi t1, s1, 512
  vse64.v v16, (t1)
  vsetivli x0, 3, e16, mf2, tu, mu
  addi t1, s0, 6
  vle16.v v24, (t1)
  addi t1, s1, 1030
  vse16.v v24, (t1)
  fence
  lw t2, 0(s1)
  ld t3, 64(s1)
  tb_pass
  tb_handler
  .section .tcm, "aw"
  .rept 256
  .dword 0x0123456789abcdef, 0xfedcba9876543210, 0x00ff00ff00ff00ff, 0x8000000000000001
  .endr
  .section .data
resume_table: .dword 0
