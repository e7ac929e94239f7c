# classes: int,mem,ecc,idx
# spike: no
# an indexed store of 32-bit elements, each a partial word, whose elements 0 to 5 all go to bank 0
# and wait there one behind the other while element 6 reads a word of bank 1 that holds a
# double-bit error. Its later elements go to the other banks. The store ends at element 6 within the report
# bound, elements 0 to 5 are written and nothing at or after element 6 (the harness compares the
# TCM at the fault), and the resumed store writes each element once
#include "tb.inc"
  tb_start
  li s0, TCM + 0xD000
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  vid.v v8
  vadd.vi v8, v8, 7
  vse64.v v8, (s0)
  fence
  la s1, offsets
  vsetivli x0, 16, e32, m1, ta, ma
  vle32.v v4, (s1)
  vid.v v5
  vadd.vx v5, v5, s1
  li t5, TCM + 0xD188
  li t6, TB_CTRL
  sd t5, 0(t6)
store:
  vsuxei32.v v5, (s0), v4
  tb_expect_fault 1, 7, 6, 10
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  vle64.v v16, (s0)
  tb_finish
  tb_handler
  .section .data
  .align 3
resume_table: .dword store, 0
offsets: .word 0, 64, 128, 192, 256, 320, 392, 16, 24, 32, 40, 48, 56, 72, 80, 88
  .section .tbcfg
  .ascii "tcm_fault_latency\n"
  .ascii "check 0x1000d000 0x200\n"
