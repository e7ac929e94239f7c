# classes: int,mem,mul,illegal,misalign
# the core takes results rarely, so each trap's message waits many cycles while younger loads, stores and
# arithmetic sit behind it; none of them may write a register or memory, and the message may not change
# while it waits (the harness compares registers and memory with the model at every trap)
#include "tb.inc"
  tb_start
  li s0, TCM
  li s1, TCM + 0x2000
  li s2, 12
  vsetvli t0, x0, e64, m1, ta, mu
  vle64.v v1, (s0)
  addi a7, s0, 64
  vle64.v v2, (a7)

1:
  # misaligned load, younger store, load and adds behind it
  vsetivli t0, 8, e32, m1, tu, mu
  addi a0, s0, 2
  vle32.v v3, (a0)
  vse32.v v1, (s1)
  vadd.vv v4, v1, v2
  addi a7, s0, 128
  vle32.v v1, (a7)
  addi a7, s1, 32
  vse32.v v4, (a7)

  # illegal instruction (vill after a reserved vtype), younger stores behind it
  li a1, 0x3f
  vsetvl t1, x0, a1
  vadd.vv v5, v1, v2
  vsetivli t0, 8, e64, m1, tu, mu
  addi a7, s1, 64
  vse64.v v2, (a7)
  vmul.vv v6, v1, v2

  # misaligned store with a younger load of the same words
  addi a0, s1, 132
  vse64.v v2, (a0)
  addi a7, s1, 128
  vle64.v v7, (a7)
  vsub.vv v2, v2, v7

  addi s1, s1, 192
  addi s0, s0, 8
  addi s2, s2, -1
  bnez s2, 1b

  tb_expect_fault 36, 6, 0, 1
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tcm, "aw"
  .set n, 1
  .rept 128
  .dword (n * 0x2545f4914f6cdd1d) ^ (n << 5)
  .set n, n + 1
  .endr
  .section .tbcfg
  .ascii "core result_ready 0.04\n"
  .ascii "core issue_valid 1\n"
  .ascii "witness trap_held 100\n"
