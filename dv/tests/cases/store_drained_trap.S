# classes: int,mem,illegal,misalign
# an illegal instruction or a misaligned store with a younger store issued behind it; store drained
# must stay low until the younger store is flushed, also in the cycle in which the exception is taken
#include "tb.inc"
  tb_start
  li s0, TCM
  li s1, TCM + 0x8000
  addi s2, s1, 2
  li s3, 48
  vsetivli x0, 16, e32, m1, tu, mu
  vle32.v v1, (s0)
1:
  .word 0x0e430157  # vrsub.vv v2, v4, v6 (reserved)
  vse32.v v1, (s1)
  vse32.v v1, (s2)
  vse8.v v1, (s1)
  addi s1, s1, 64
  addi s2, s2, 64
  addi s3, s3, -1
  bnez s3, 1b
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tcm, "aw"
  .set n, 1
  .rept 64
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 7)
  .set n, n + 1
  .endr
  .section .tbcfg
  .ascii "max_cycles 1000000\n"
