# classes: int,mem,ecc,axi,stride,misalign,illegal,mul,axierr
# spike: no
# an AXI load right behind an older instruction that faults: a TCM load with a double-bit error at its
# last element, resumed and skipped, a misaligned load and store, an illegal instruction, an AXI load with
# SLVERR, and a TCM load behind a divide chain. The younger load must not reach the bus before the fault,
# so the harness fails on any address of the read-once range read twice
#include "tb.inc"
  tb_start
  li s0, TCM + 0x5000
  li s1, TB_CTRL
  li s2, 0x800A0000
  li s3, 64
  li s4, 0x8008FF80

  # double-bit error at the last element, resumed after the handler clears it
  addi a0, s0, 56
  sd a0, 0(s1)
  vsetivli x0, 8, e64, m1, ta, ma
resumed:
  vle64.v v1, (s0)
  vlse64.v v2, (s2), s3

  # the same, skipped by the handler
  addi a0, s0, 120
  sd a0, 0(s1)
  addi a7, s0, 64
  vle64.v v3, (a7)
  addi a7, s2, 8
  vlse64.v v4, (a7), s3

  # misaligned load and store
  addi a7, s0, 4
  vle64.v v5, (a7)
  addi a7, s2, 16
  vlse64.v v6, (a7), s3
  addi a7, s0, 132
  vse64.v v5, (a7)
  addi a7, s2, 24
  vlse64.v v7, (a7), s3

  # illegal instruction under a reserved vtype
  li a1, 0x3f
  vsetvl x0, s3, a1
  vadd.vv v8, v1, v2
  vsetivli x0, 8, e64, m1, ta, ma
  addi a7, s2, 32
  vlse64.v v9, (a7), s3

  # AXI load whose third element gets SLVERR
  vlse64.v v10, (s4), s3
  addi a7, s2, 40
  vlse64.v v11, (a7), s3

  # TCM load with a double-bit error behind a divide chain
  addi a0, s0, 240
  sd a0, 0(s1)
  vdivu.vv v12, v1, v2
  vdivu.vv v13, v12, v2
  vadd.vv v14, v13, v12
  addi a7, s0, 192
  vle64.v v15, (a7)
  addi a7, s2, 48
  vlse64.v v16, (a7), s3

  tb_expect_fault 7, 5, 6, 1
  tb_pass
  tb_handler
  .section .data
resume_table: .dword resumed, 0
  .section .tcm, "aw"
  .set n, 1
  .rept 64
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 3)
  .set n, n + 1
  .endr
  .section .l2data, "aw"
  .align 12
  .set n, 1
  .rept 512
  .dword (n * 0x2545f4914f6cdd1d) | 1
  .set n, n + 1
  .endr
  .section .tbcfg
  .ascii "region 0x80090000 0x1000 slverr\n"
  .ascii "read_once 0x800A0000 0x1000\n"
