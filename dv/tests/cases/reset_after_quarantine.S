# classes: int,mem,axi
# standalone: no
# runs after a reset that ended a quarantine: STATUS reads back its reset value in the first cycle after
# reset, and AXI loads and stores to an answering target work again
#include "tb.inc"
  .section .text.init
  .globl _start
_start:
  apb_read s1, 0x008
  la t0, trap_handler
  csrw mtvec, t0
  li t0, 0x6600
  csrs mstatus, t0
  tb_expect s1, 0x6, 1

  vsetivli x0, 8, e64, m1, ta, ma
  la s2, remote
  vle64.v v1, (s2)
  vadd.vi v2, v1, 5
  addi a7, s2, 64
  vse64.v v2, (a7)
  li a6, 16
  vlse64.v v3, (s2), a6
  la s3, area
  vse64.v v3, (s3)
  fence
  ld s4, 64(s2)
  ld s5, 0(s2)
  addi s5, s5, 5
  tb_expect_reg s4, s5, 2
  apb_read s1, 0x008
  tb_expect_bits s1, 1, 0, 3
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .l2data, "aw"
  .align 6
remote:
  .set n, 0
  .rept 32
  .dword 0x6600000000000011 + n * 0x0000030000000300
  .set n, n + 1
  .endr
  .section .tcm, "aw"
area:
  .rept 32
  .dword 0
  .endr
  .section .tbcfg
  .ascii "check 0x1001c000 0x1000\n"
