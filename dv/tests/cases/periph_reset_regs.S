# classes: int,mem,axi
# standalone: no
# runs after a reset under traffic; its first register read is presented in the first cycle after reset, and
# every register must be back at its reset value
#include "tb.inc"
  .section .text.init
  .globl _start
_start:
  apb_read s1, 0x004
  apb_read s2, 0x010
  apb_read s3, 0x014
  apb_read s4, 0x018
  la t0, trap_handler
  csrw mtvec, t0
  li t0, 0x6600
  csrs mstatus, t0
  tb_expect s1, 0x2, 1
  tb_expect s2, 0x7, 2
  tb_expect s3, 4096, 3
  tb_expect s4, 1024, 4
  apb_read s1, 0x000
  tb_expect s1, 0x414C5901, 5
  apb_read s1, 0x008
  tb_expect s1, 0x6, 6
  apb_read s1, 0x00C
  tb_expect s1, 0, 7
  apb_read s1, 0x020
  tb_expect s1, 0, 8
  apb_read s1, 0x024
  tb_expect s1, 0, 9
  apb_read s1, 0x028
  tb_expect s1, 0, 10
  apb_read s1, 0x030
  tb_expect s1, 0, 11
  apb_read s1, 0x040 + 4 * 6
  tb_expect s1, 0, 12
  apb_read s1, 0x08C
  tb_expect s1, 0, 13
  apb_read s1, 0x0D0
  tb_expect s1, 0, 14

  # the AXI port works after the reset
  vsetivli x0, 8, e64, m1, ta, ma
  li s5, 0x800E0000
  vmv.v.i v1, 3
  vse64.v v1, (s5)
  vle64.v v2, (s5)
  fence
  ld s1, 56(s5)
  tb_expect s1, 3, 15
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
