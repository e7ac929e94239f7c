# classes: int,mem,ecc,seg,mask
# a unit-stride segment store whose consecutive active segments share a word that holds a
# double-bit error and together cover it whole: their writes to that word leave as one write, which
# replaces the word, so the store completes without a fault and a load of the word reads the new value
#include "tb.inc"
  tb_start
  li s0, TCM
  li a1, 64
  vsetvli x0, a1, e64, m8, ta, mu
  vle64.v v8, (s0)

  # segments 5 and 6 of six bytes share bytes 32 to 39
  li s1, TCM + 0x5000
  li t0, TCM + 0x5020
  li t1, TB_CTRL
  sd t0, 0(t1)
  vsetivli x0, 16, e16, m1, tu, mu
  vsseg3e16.v v8, (s1)
  vle16.v v20, (s1)

  # the same with a mask that leaves segments 5 and 6 active and their neighbours off
  li s1, TCM + 0x5100
  li t0, TCM + 0x5120
  li t1, TB_CTRL
  sd t0, 0(t1)
  li t0, 0x0260
  vsetivli x0, 1, e64, m1, tu, mu
  vmv.s.x v0, t0
  vsetivli x0, 16, e16, m1, tu, mu
  vsseg3e16.v v11, (s1), v0.t
  vle16.v v21, (s1)

  # two-field bytes: segments 4 to 7 of two bytes cover word 8 to 15
  li s1, TCM + 0x5200
  li t0, TCM + 0x5208
  li t1, TB_CTRL
  sd t0, 0(t1)
  vsetivli x0, 12, e8, m1, tu, mu
  vsseg2e8.v v14, (s1)
  vle8.v v22, (s1)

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
