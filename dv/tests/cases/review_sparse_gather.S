# classes: int,mem,idx,mask
# gathers and scatters at SEW 8 and LMUL 8 with vl = 512 whose only active element is the last, or
# the first and the last, so every index group between them is passed over
#include "tb.inc"
  tb_start
  li s0, TCM
  li s1, TCM + 0x8000
  li s8, 512
  vsetvli x0, s8, e8, m8, tu, mu
  vle8.v v8, (s0)
  addi s9, s0, 512
  vle8.v v16, (s9)
  la s11, last_only
  vsetivli x0, 8, e64, m1, tu, mu
  vle64.v v0, (s11)
  vsetvli x0, s8, e8, m8, tu, mu
  vluxei8.v v24, (s0), v8, v0.t
  vsuxei8.v v16, (s1), v8, v0.t
  vloxei8.v v24, (s0), v16, v0.t
  vsoxei8.v v8, (s1), v16, v0.t
  addi s11, s11, 64
  vsetivli x0, 8, e64, m1, tu, mu
  vle64.v v0, (s11)
  vsetvli x0, s8, e8, m8, tu, mu
  vluxei8.v v24, (s0), v16, v0.t
  vsuxei8.v v8, (s1), v16, v0.t

  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .align 6
last_only:
  .dword 0, 0, 0, 0, 0, 0, 0, 0x8000000000000000
first_last:
  .dword 1, 0, 0, 0, 0, 0, 0, 0x8000000000000000
  .section .tcm, "aw"
  .set n, 1
  .rept 512
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 7)
  .set n, n + 1
  .endr
