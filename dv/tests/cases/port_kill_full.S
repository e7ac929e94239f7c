# classes: int,mem,mul
# the core holds back its commits so the instruction buffer stays full, kills wrong-path and program
# instructions while four are held and issues in the cycle of a kill; every result and register write
# is compared with the model
#include "tb.inc"
  tb_start
  li s0, TCM
  li s1, TCM + 0x4000
  li s2, 40
  li s3, 0
  vsetvli t0, x0, e32, m2, ta, mu
  vle32.v v2, (s0)
  vle32.v v10, (s0)

1:
  vsetvli t1, s2, e32, m2, tu, mu
  vadd.vx v4, v2, s2
  vmv.x.s a0, v4
  add s3, s3, a0
  vse32.v v4, (s1)
  vle32.v v6, (s1)
  vxor.vv v2, v6, v2
  vmsltu.vx v0, v2, s3
  vmul.vv v10, v10, v4, v0.t
  vsetivli t2, 3, e64, m1, ta, ma
  vmv.x.s a1, v10
  add s3, s3, a1
  csrr a2, vl
  add s3, s3, a2
  addi s1, s1, 72
  addi s2, s2, -1
  bnez s2, 1b

  # results that the core must take in order after the storm
  vsetvli t0, x0, e32, m2, ta, mu
  vse32.v v10, (s1)
  addi a7, s1, 256
  vse32.v v2, (a7)
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tcm, "aw"
  .set n, 1
  .rept 64
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 11)
  .set n, n + 1
  .endr
  .section .tbcfg
  .ascii "core issue_valid 1\n"
  .ascii "core commit_delay 14\n"
  .ascii "core junk 0.35\n"
  .ascii "core rekill 0.08\n"
  .ascii "witness kill_full 4\n"
  .ascii "witness commit_full 4\n"
  .ascii "witness issue_kill 1\n"
  .ascii "witness offer_full 20\n"
