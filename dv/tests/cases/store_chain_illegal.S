# classes: int,mem,illegal,mask
# an illegal instruction between two back-to-back stores: the first store is written, the illegal one
# traps, and the second is flushed and issued again after the handler. Its address is a base plus
# mcause << 8, zero on its first issue and 0x200 on the second, so a write left from the flushed issue
# stays in memory for the final compare. The same with an illegal store between stores to one word
#include "tb.inc"
  tb_start
  li s0, TCM
  li a1, 64
  vsetvli x0, a1, e64, m8, ta, mu
  vle64.v v8, (s0)
  vsetivli x0, 8, e64, m1, ta, mu
  vadd.vi v1, v9, 1
  vadd.vi v2, v10, 2

  # an OP-V encoding that is reserved: vadd with a misaligned LMUL 2 destination
  li s1, TCM + 0x3000
  li t0, 0
  vsetivli x0, 8, e64, m2, ta, mu
  vse64.v v8, (s1)
  vadd.vv v3, v8, v10
  slli a5, t0, 8
  add a5, a5, s1
  addi a5, a5, 0x100
  vsetivli x0, 16, e8, m1, ta, mu
  vse8.v v1, (a5)
  tb_expect_fault 1, 2, 0, 10

  # both stores on the same words, a vector store after the first one that is illegal
  li s1, TCM + 0x3800
  li t0, 0
  vsetivli x0, 16, e8, m1, ta, mu
  vse8.v v1, (s1)
  vsetivli x0, 8, e64, m1, ta, mu
  vse64.v v3, (s1)
  vsetivli x0, 16, e8, m2, ta, mu
  vse16.v v3, (s1)
  slli a5, t0, 8
  add a5, a5, s1
  vsetivli x0, 16, e8, m1, ta, mu
  vse8.v v2, (a5)
  tb_expect_fault 2, 2, 0, 11

  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tcm, "aw"
  .set n, 1
  .rept 64
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 3)
  .set n, n + 1
  .endr
