# classes: int,mem,axi,stride
# harness: --reset-at 3500
# then: reset_first_axi.S
# keeps AXI loads and stores in flight behind a slow target, with TCM loads and stores between them,
# until the harness resets the design together with the bus models
#include "tb.inc"
  tb_start
  li s0, TCM
  la s1, source
  li s2, 0x800C0000
  li s3, 100000
  li s4, 24
  apb_write 0x004, 0x3
loop:
  vsetvli a0, x0, e64, m4, ta, ma
  vle64.v v4, (s1)
  vlse64.v v8, (s1), s4
  vadd.vi v12, v4, 1
  vse64.v v12, (s2)
  vle64.v v16, (s0)
  vsse64.v v8, (s2), s4
  addi a7, s0, 256
  vse64.v v16, (a7)
  addi s3, s3, -1
  bnez s3, loop
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .l2data, "aw"
  .align 6
source:
  .set n, 0
  .rept 128
  .dword 0x3c0000000000003c + n * 0x0001000100010000
  .set n, n + 1
  .endr
  .section .tbcfg
  .ascii "stalls 0.5 0.5\n"
  .ascii "latency 20 60\n"
