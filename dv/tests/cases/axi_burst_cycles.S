# classes: int,mem,axi
# harness: --verbose --no-traffic
# spike: no
# cycles of a 512-byte unit-stride load and store to the L2 model, which answers 20 cycles after each read
# address and after the last beat of each write, and never stalls a channel; make test-axi-cycles prints
# them. Each figure is the counter span around one access less the same span around no instruction
#include "tb.inc"

  .equ CYCLE_LO, 0x0c0
  .equ CYCLE_HI, 0x0c4
  .equ MARKER, 0x4158000000000000

  .macro span op:vararg
  li t2, 64
  vsetvli t0, t2, e64, m8, ta, ma
  sw x0, CYCLE_LO(s2)
  .ifnb \op
  \op
  .endif
  vsetvli t0, t2, e64, m8, ta, ma
  mv t3, t0
  lwu s3, CYCLE_LO(s2)
  lwu t1, CYCLE_HI(s2)
  slli t1, t1, 32
  or s3, s3, t1
  .endm

  .macro report id
  li t4, MARKER | (\id << 32)
  or t4, t4, s3
  li t5, TB_CTRL + 0x18
  sd t4, 0(t5)
  .endm

  tb_start
  li s2, TB_APB
  li s0, 0x80090000
  li s1, 0x80091000
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  vid.v v16

  span
  mv s4, s3
  report 0
  span vle64.v v8, (s0)
  sub s3, s3, s4
  report 1
  span vse64.v v16, (s1)
  sub s3, s3, s4
  report 2
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "axi_burst_beats 8\n"
  .ascii "latency 20 20\n"
  .ascii "stalls 1 1\n"
  .ascii "traffic 0\n"
  .ascii "eager\n"
