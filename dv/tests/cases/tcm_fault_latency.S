# classes: int,mem,ecc,stride,seg
# spike: no
# double-bit errors reported within 16 cycles of the later of the macro read that returned the error
# and the instruction becoming oldest, measured by the harness: a long strided byte load and an
# eight-field segment load of two groups, each failing early with many elements still to read
#include "tb.inc"
  tb_start
  li s0, TCM + 0xB000
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  vid.v v8
  vse64.v v8, (s0)
  addi s1, s0, 512
  vse64.v v8, (s1)
  addi s1, s1, 512
  vse64.v v8, (s1)
  addi s1, s1, 512
  vse64.v v8, (s1)
  fence

  # strided bytes, 256 elements 8 bytes apart, element 6 bad
  li t5, TCM + 0xB030
  li t6, TB_CTRL
  sd t5, 0(t6)
  li t0, 256
  vsetvli x0, t0, e8, m4, ta, ma
  li s2, 8
  vlse8.v v8, (s0), s2
  tb_expect_fault 1, 5, 6, 10
  li t6, TB_CTRL + 0x10
  sd x0, 0(t6)

  # eight fields of 64 bits, eight segments in two groups, field 1 of segment 0 bad
  li t5, TCM + 0xB008
  li t6, TB_CTRL
  sd t5, 0(t6)
  vsetivli x0, 8, e64, m1, ta, ma
  vlseg8e64.v v8, (s0)
  tb_expect_fault 2, 5, 0, 20
  li t6, TB_CTRL + 0x10
  sd x0, 0(t6)
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "tcm_fault_latency\n"
