# classes: int,mem,axi,mask
# unit-stride AXI loads whose groups do not start on a word, with the shared word as the 16th word of a
# full burst and as the last word of a page: the burst is full only when the repeat makes the word whole,
# otherwise it keeps the words before it and the shared word is a 4-byte read of its own
#include "tb.inc"
  tb_start
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  vid.v v8
  li t1, 0x0807060504030201
  vmul.vx v8, v8, t1
  vadd.vx v8, v8, t1
  li s0, 0x80720000
  vse64.v v8, (s0)
  li s0, 0x80720200
  vse64.v v8, (s0)
  li s0, 0x80720400
  vse64.v v8, (s0)
  li s0, 0x80720e00
  vse64.v v8, (s0)
  li s0, 0x80721000
  vse64.v v8, (s0)
  li s0, 0x80721e00
  vse64.v v8, (s0)
  li s0, 0x80722e00
  vse64.v v8, (s0)
  li s0, 0x80723000
  vse64.v v8, (s0)
  fence
  la s8, masks

  # word 0x88 is the 16th word of the burst from 0x10, read whole with both copies
  li s0, 0x8072000c
  li t0, 40
  vsetvli x0, t0, e32, m4, ta, mu
  vle32.v v16, (s0)

  # the load ends on word 0x288, the 16th word: the burst keeps 15 words and 0x288 is a half
  li s0, 0x8072020c
  li t0, 32
  vsetvli x0, t0, e32, m4, ta, mu
  vle32.v v16, (s0)

  # the repeat of word 0x488 is off: 0x488 is a half and word 0x490 starts a run
  ld t1, 0(s8)
  vsetivli x0, 1, e64, m1, ta, ma
  vmv.s.x v0, t1
  li s0, 0x8072040c
  li t0, 40
  vsetvli x0, t0, e32, m4, ta, mu
  vle32.v v16, (s0), v0.t

  # word 0xff8 ends the page and is shared, the next burst starts at 0x1000
  li s0, 0x80720fdc
  li t0, 16
  vsetvli x0, t0, e32, m1, ta, mu
  vle32.v v16, (s0)

  # the load ends on word 0x1ff8 at the page end, a half
  li s0, 0x80721fdc
  li t0, 8
  vsetvli x0, t0, e32, m1, ta, mu
  vle32.v v16, (s0)

  # the tail copy of word 0x3000 opens the next page and is a half
  li s0, 0x80722fc2
  li t0, 32
  vsetvli x0, t0, e16, m1, ta, mu
  vle16.v v16, (s0)

  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .align 3
masks:
  .dword 0xfeffffffff
  .section .tbcfg
  .ascii "axi_window 0x80720000 0x4000\n"
  .ascii "aw 0x80720000 7 4\n"
  .ascii "aw 0x80720080 7 4\n"
  .ascii "aw 0x80720100 7 4\n"
  .ascii "aw 0x80720180 7 4\n"
  .ascii "aw 0x80720200 7 4\n"
  .ascii "aw 0x80720280 7 4\n"
  .ascii "aw 0x80720300 7 4\n"
  .ascii "aw 0x80720380 7 4\n"
  .ascii "aw 0x80720400 7 4\n"
  .ascii "aw 0x80720480 7 4\n"
  .ascii "aw 0x80720500 7 4\n"
  .ascii "aw 0x80720580 7 4\n"
  .ascii "aw 0x80720e00 7 4\n"
  .ascii "aw 0x80720e80 7 4\n"
  .ascii "aw 0x80720f00 7 4\n"
  .ascii "aw 0x80720f80 7 4\n"
  .ascii "aw 0x80721000 7 4\n"
  .ascii "aw 0x80721080 7 4\n"
  .ascii "aw 0x80721100 7 4\n"
  .ascii "aw 0x80721180 7 4\n"
  .ascii "aw 0x80721e00 7 4\n"
  .ascii "aw 0x80721e80 7 4\n"
  .ascii "aw 0x80721f00 7 4\n"
  .ascii "aw 0x80721f80 7 4\n"
  .ascii "aw 0x80722e00 7 4\n"
  .ascii "aw 0x80722e80 7 4\n"
  .ascii "aw 0x80722f00 7 4\n"
  .ascii "aw 0x80722f80 7 4\n"
  .ascii "aw 0x80723000 7 4\n"
  .ascii "aw 0x80723080 7 4\n"
  .ascii "aw 0x80723100 7 4\n"
  .ascii "aw 0x80723180 7 4\n"
  .ascii "ar 0x8072000c 0 2\n"
  .ascii "ar 0x80720010 7 4\n"
  .ascii "ar 0x80720090 1 4\n"
  .ascii "ar 0x807200a8 0 2\n"
  .ascii "ar 0x8072020c 0 2\n"
  .ascii "ar 0x80720210 7 4\n"
  .ascii "ar 0x80720288 0 2\n"
  .ascii "ar 0x8072040c 0 2\n"
  .ascii "ar 0x80720410 7 4\n"
  .ascii "ar 0x80720488 0 2\n"
  .ascii "ar 0x80720490 1 4\n"
  .ascii "ar 0x807204a8 0 2\n"
  .ascii "ar 0x80720fdc 0 2\n"
  .ascii "ar 0x80720fe0 1 4\n"
  .ascii "ar 0x80721000 1 4\n"
  .ascii "ar 0x80721018 0 2\n"
  .ascii "ar 0x80721fdc 0 2\n"
  .ascii "ar 0x80721fe0 1 4\n"
  .ascii "ar 0x80721ff8 0 2\n"
  .ascii "ar 0x80722fc0 3 4\n"
  .ascii "ar 0x80723000 0 2\n"
