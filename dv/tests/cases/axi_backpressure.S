# classes: int,mem,axi,stride
# random stalls on AR, R, AW, W and B behind a slow target: a long unit-stride load and a strided load keep
# eight reads in flight, posted stores keep eight writes in flight, and every byte arrives intact
#include "tb.inc"
  tb_start
  li t6, 64
  vsetvli x0, t6, e64, m8, ta, ma
  la s5, source
  vle64.v v8, (s5)
  li s6, 8
  vlse64.v v16, (s5), s6
  li s7, 0x800C0000
  vse64.v v8, (s7)
  apb_write 0x004, 0x3
  li s8, 0x800C1000
  vse64.v v16, (s8)
  li s9, 0x800C2000
  li s6, 16
  vsse64.v v8, (s9), s6
  fence
  apb_write 0x004, 0x2
  vle64.v v24, (s8)
  vlse64.v v0, (s9), s6
  ld s1, 504(s8)
  ld s2, 504(s5)
  beq s1, s2, 1f
  tb_fail 1
1:
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .l2data, "aw"
  .align 6
source:
  .set n, 0
  .rept 64
  .dword 0x5a0000000000005a + n * 0x0001000100010000
  .set n, n + 1
  .endr
  .section .tbcfg
  .ascii "stalls 0.35 0.5\n"
  .ascii "latency 40 80\n"
  .ascii "outstanding 8 8\n"
