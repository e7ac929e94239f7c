# classes: int,mem,axi
# unit-stride AXI loads of every element width below 64 from bases that are not a multiple of 8: the word
# two groups share is read once inside its run, as a whole word when the two copies together hold bytes
# of both halves, and the bursts follow the burst rule of the manager
#include "tb.inc"
  tb_start
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  vid.v v8
  li t1, 0x0807060504030201
  vmul.vx v8, v8, t1
  vadd.vx v8, v8, t1
  li s0, 0x80700000
  vse64.v v8, (s0)
  li s0, 0x80700200
  vse64.v v8, (s0)
  li s0, 0x80700400
  vse64.v v8, (s0)
  li s0, 0x80700600
  vse64.v v8, (s0)
  li s0, 0x80700800
  vse64.v v8, (s0)
  li s0, 0x80700a00
  vse64.v v8, (s0)
  fence

  # e8 from byte 1: the tail copy holds one byte, the repeat the other seven
  li s0, 0x80700001
  li t0, 64
  vsetvli x0, t0, e8, m1, ta, ma
  vle8.v v16, (s0)
  # e8 from byte 7: the tail copy holds seven bytes, the repeat one
  li s0, 0x80700107
  li t0, 100
  vsetvli x0, t0, e8, m2, ta, ma
  vle8.v v16, (s0)
  # e8 from byte 3, ending on a tail copy of one half
  li s0, 0x80700203
  li t0, 37
  vsetvli x0, t0, e8, m1, ta, ma
  vle8.v v16, (s0)
  # e16 from byte 2
  li s0, 0x80700302
  li t0, 40
  vsetvli x0, t0, e16, m2, ta, ma
  vle16.v v16, (s0)
  # e16 from byte 6, ending on the repeat
  li s0, 0x80700406
  li t0, 33
  vsetvli x0, t0, e16, m2, ta, ma
  vle16.v v16, (s0)
  # e32 from byte 4: both copies are halves, read whole in 8-beat bursts
  li s0, 0x80700504
  li t0, 64
  vsetvli x0, t0, e32, m4, ta, ma
  vle32.v v16, (s0)
  # element 31 is the word at 0x580, shared by groups 3 and 4
  li t0, 31
  vslidedown.vx v20, v16, t0
  vmv.x.s a0, v20
  tb_check a0, 0xffffffffc4936231, 1
  # e8 from byte 5 over 256 bytes
  li s0, 0x80700805
  li t0, 256
  vsetvli x0, t0, e8, m4, ta, ma
  vle8.v v16, (s0)

  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "axi_window 0x80700000 0x1000\n"
  .ascii "aw 0x80700000 7 4\n"
  .ascii "aw 0x80700080 7 4\n"
  .ascii "aw 0x80700100 7 4\n"
  .ascii "aw 0x80700180 7 4\n"
  .ascii "aw 0x80700200 7 4\n"
  .ascii "aw 0x80700280 7 4\n"
  .ascii "aw 0x80700300 7 4\n"
  .ascii "aw 0x80700380 7 4\n"
  .ascii "aw 0x80700400 7 4\n"
  .ascii "aw 0x80700480 7 4\n"
  .ascii "aw 0x80700500 7 4\n"
  .ascii "aw 0x80700580 7 4\n"
  .ascii "aw 0x80700600 7 4\n"
  .ascii "aw 0x80700680 7 4\n"
  .ascii "aw 0x80700700 7 4\n"
  .ascii "aw 0x80700780 7 4\n"
  .ascii "aw 0x80700800 7 4\n"
  .ascii "aw 0x80700880 7 4\n"
  .ascii "aw 0x80700900 7 4\n"
  .ascii "aw 0x80700980 7 4\n"
  .ascii "aw 0x80700a00 7 4\n"
  .ascii "aw 0x80700a80 7 4\n"
  .ascii "aw 0x80700b00 7 4\n"
  .ascii "aw 0x80700b80 7 4\n"
  .ascii "ar 0x80700000 3 4\n"
  .ascii "ar 0x80700040 0 2\n"
  .ascii "ar 0x80700104 0 2\n"
  .ascii "ar 0x80700108 6 4\n"
  .ascii "ar 0x80700168 0 2\n"
  .ascii "ar 0x80700200 2 4\n"
  .ascii "ar 0x80700300 4 4\n"
  .ascii "ar 0x80700350 0 2\n"
  .ascii "ar 0x80700404 0 2\n"
  .ascii "ar 0x80700408 4 4\n"
  .ascii "ar 0x80700504 0 2\n"
  .ascii "ar 0x80700508 7 4\n"
  .ascii "ar 0x80700580 7 4\n"
  .ascii "ar 0x80700600 0 2\n"
  .ascii "ar 0x80700804 0 2\n"
  .ascii "ar 0x80700808 7 4\n"
  .ascii "ar 0x80700880 7 4\n"
  .ascii "ar 0x80700900 0 3\n"
