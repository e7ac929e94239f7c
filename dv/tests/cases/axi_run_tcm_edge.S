# classes: int,mem,axi
# spike: no
# unit-stride runs that meet the TCM: a load and a store whose first element group lies in an AXI
# target just below the TCM and the rest in it, a load that starts in the TCM and goes on past its
# end, and a load of eight unaligned groups, five words each, at a slow target
# The AXI target just below the TCM lies outside the memory that Spike is given, so the program does
# not run on Spike
#include "tb.inc"
  tb_start
  li t6, 64
  vsetvli x0, t6, e64, m8, ta, ma
  li s5, 0x0FFFFFE0
  vle64.v v8, (s5)
  vadd.vi v8, v8, 1
  vse64.v v8, (s5)
  li t6, 128
  vsetvli x0, t6, e32, m8, ta, ma
  li s6, 0x80000004
  vle32.v v16, (s6)
  li s6, 0x1001FFF0
  li t6, 16
  vsetvli x0, t6, e64, m2, ta, ma
  vle64.v v0, (s6)
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "latency 100 100\n"
