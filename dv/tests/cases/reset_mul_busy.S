# classes: int,mem,mul,mask,fixed
# harness: --reset-at 2500
# then: reset_first_trap.S
# keeps divides, multiplies, masked adds, loads and stores in flight until the harness resets the
# design
#include "tb.inc"
  tb_start
  li s0, TCM
  li s1, TCM + 0x9000
  li s2, 100000
loop:
  vsetvli a0, x0, e32, m4, tu, mu
  vle32.v v4, (s0)
  vdivu.vv v8, v4, v4
  vmul.vv v12, v8, v4
  vmsltu.vv v0, v4, v12
  vadd.vi v12, v12, 3, v0.t
  vse32.v v12, (s1)
  vsetivli a1, 7, e8, mf2, ta, ma
  csrwi vxrm, 2
  vaadd.vv v16, v4, v12
  addi s2, s2, -1
  bnez s2, loop
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
