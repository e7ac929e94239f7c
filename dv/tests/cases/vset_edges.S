# classes: int,mem,vtype,illegal
# vsetvli, vsetivli and vsetvl at the edges: AVL above VLMAX, the x0 forms, fractional LMUL
# limits, reserved vtype fields, and arithmetic that follows each setting
#include "tb.inc"

.macro probe
  csrr a1, vl
  csrr a2, vtype
  vadd.vi v2, v1, 1
  vse8.v v2, (s1)
  addi s1, s1, 64
.endm

  tb_start
  li s0, TCM
  li s1, TCM + 0x8000
  li s8, 64
  vsetvli x0, s8, e8, m1, tu, mu
  vle8.v v1, (s0)
  vle8.v v2, (s0)

  # avl at, just above and far above vlmax
  vsetvli a0, x0, e8, m8, tu, mu
  li s8, 513
  vsetvli a0, s8, e8, m8, tu, mu
  li s8, 1000
  vsetvli a0, s8, e16, m4, ta, ma
  li s8, -1
  vsetvli a0, s8, e64, m1, tu, mu
  probe
  li s8, 9
  vsetvli a0, s8, e64, m1, tu, mu
  probe
  vsetvli x0, s8, e32, m1, tu, ma
  probe

  # x0, x0 keeps vl while the ratio holds
  li s8, 5
  vsetvli a0, s8, e16, m2, tu, mu
  vsetvli x0, x0, e8, m1, tu, mu
  probe
  vsetvli x0, x0, e64, m8, ta, mu
  csrr a1, vl
  vsetvli x0, x0, e32, m4, tu, ma
  csrr a1, vl

  # x0, x0 that changes the ratio sets vill
  vsetvli x0, x0, e32, m1, tu, mu
  probe
  csrr a3, vl

  # fractional lmul limits
  vsetvli a0, x0, e8, mf8, tu, mu
  probe
  vsetvli a0, x0, e16, mf8, tu, mu
  probe
  vsetvli a0, x0, e16, mf4, tu, mu
  vsetvli a0, x0, e32, mf2, tu, mu
  vsetvli a0, x0, e64, mf2, tu, mu
  probe
  vsetvli a0, x0, e32, mf4, tu, mu
  probe

  # vsetivli at its limits
  vsetivli a0, 31, e8, mf8, tu, mu
  probe
  vsetivli a0, 0, e8, m1, tu, mu
  probe
  vsetivli a0, 31, e64, m8, tu, mu
  csrr a1, vl
  vsetivli x0, 1, e16, m2, ta, ma

  # vsetvl with reserved fields: vlmul 4, vsew 4 to 7, bits above vma, the vill bit
  li s8, 17
  .irp vt, 0x04, 0x20, 0x28, 0x38, 0x100, 0x8000, 0x4000000000000000, 0x8000000000000000, 0x0c0, 0x0d7
  li s9, \vt
  vsetvl a0, s8, s9
  probe
  .endr

  # vsetvl from a register with vl read back through rd = x0
  li s9, 0x0d
  vsetvl x0, s8, s9
  probe
  vsetvl a0, x0, s9
  csrr a1, vl
  li s8, 0
  vsetvl a0, s8, s9
  probe

  # vill is cleared by the next legal setting
  li s9, 0x20
  vsetvl a0, s8, s9
  vsetivli a0, 16, e8, m1, tu, mu
  probe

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
