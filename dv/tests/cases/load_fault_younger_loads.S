# classes: int,mem,ecc
# an older load faults on a double-bit error at its last element while younger loads have reads in
# flight; after the flush and the resume the younger loads reuse the same hold-buffer slots and
# their destinations match the model
#include "tb.inc"

.macro inject addr
  csrr a0, vl
  li s8, \addr
  li s9, TB_CTRL
  sd s8, 0(s9)
.endm

  tb_start
  li s0, TCM + 0x6000
  li s2, TCM + 0x7000
  li s3, 4

1:
  inject TCM + 0x61f8
  vsetvli a1, x0, e64, m8, tu, mu
older:
  vle64.v v8, (s0)
  vle64.v v16, (s2)
  vle32.v v24, (s2)
  vsetivli x0, 16, e16, m1, tu, mu
  vle16.v v1, (s0)
  vadd.vv v2, v1, v1
  csrr a0, vl
  la s9, resume_table
  la s10, older
  sd s10, 0(s9)
  addi s2, s2, 64
  addi s3, s3, -1
  bnez s3, 1b

  # the fault at element 0 of the older load
  inject TCM + 0x6000
  vsetvli a1, x0, e32, m8, tu, mu
first:
  vle32.v v8, (s0)
  vle32.v v16, (s2)
  vle8.v v24, (s2)

  tb_pass
  tb_handler
  .section .data
resume_table: .dword older, first, 0
  .section .tcm, "aw"
  .space 0x6000
  .set n, 1
  .rept 1024
  .dword (n * 0x0123456789abcdef) ^ (n << 3)
  .set n, n + 1
  .endr
