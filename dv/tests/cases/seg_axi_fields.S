# classes: int,mem,axi,axierr,seg,stride,idx,mask
# segment loads and stores on AXI with two groups of eight fields, sparse masks, strided and indexed
# forms, at a slow target so that the words of both groups are in flight together, and SLVERR at a
# middle field: from field 5 of segment 6 on (eight fields of 64 bits, so every field is a word of its
# own), and from field 2 of segment 3 on (four fields of 32 bits, the error starting at the word
# that field 2 begins). Loads fault at that field with the fields before it written; stores write the
# fields before it and nothing after
#include "tb.inc"

  .equ L2, 0x800c0000
  .equ BAD, 0x800c8000

  tb_start
  li s1, L2
  vsetvli t1, x0, e64, m8, ta, mu
  vmv.v.i v8, -1
  li t0, 0x6db6db6db6db6d5d
  vsetivli x0, 1, e64, m1, tu, mu
  vmv.s.x v0, t0

  # whole groups in flight
  vsetivli x0, 8, e64, m1, tu, mu
  vlseg8e64.v v8, (s1)
  vsetvli t1, x0, e64, m8, ta, mu
  vadd.vi v16, v8, 3
  vsetivli x0, 8, e64, m1, tu, mu
  vlseg8e64.v v8, (s1), v0.t
  li s11, 72
  vlsseg7e64.v v1, (s1), s11, v0.t
  li a2, 16
  vsetvli x0, a2, e32, m1, tu, mu
  vid.v v24
  vsll.vi v24, v24, 5
  vluxseg4ei32.v v8, (s1), v24, v0.t
  li s10, L2 + 0x1000
  vsetivli x0, 8, e64, m1, tu, mu
  vsseg8e64.v v16, (s10), v0.t
  li a2, 16
  vsetvli x0, a2, e32, m1, tu, mu
  addi s10, s10, 0x400
  vsoxseg4ei32.v v16, (s10), v24, v0.t

  # SLVERR from field 5 of segment 6
  vsetvli t1, x0, e64, m8, ta, mu
  vmv.v.i v8, -1
  vsetivli x0, 8, e64, m1, tu, mu
  li s9, BAD - 6 * 64 - 5 * 8
  vlseg8e64.v v8, (s9), v0.t
  tb_expect_fault 1, 5, 6, 10
  vsseg8e64.v v16, (s9), v0.t
  tb_expect_fault 2, 7, 6, 11

  # SLVERR from field 2 of segment 3, the word field 2 begins
  vsetvli t1, x0, e64, m8, ta, mu
  vmv.v.i v8, -1
  li a2, 16
  vsetvli x0, a2, e32, m1, tu, mu
  li s9, BAD - 3 * 16 - 2 * 4
  vlseg4e32.v v8, (s9), v0.t
  tb_expect_fault 3, 5, 3, 12
  vsseg4e32.v v16, (s9), v0.t
  tb_expect_fault 4, 7, 3, 13

  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "region 0x800c8000 0x1000 slverr\n"
  .ascii "latency 30 60\n"
