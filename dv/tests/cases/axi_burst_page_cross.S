# classes: int,mem,axi
# unit-stride runs to the AXI manager become INCR bursts of at most 8 beats of 16 bytes that are split at
# 4 KiB boundaries: 512-byte runs, runs crossing a page, runs starting at an odd word and a byte store;
# every request in the window is the one the specification gives, and the data match the model
#include "tb.inc"
  tb_start
  li s0, 0x80090000
  li t0, 512
  vsetvli x0, t0, e8, m8, ta, ma
  vid.v v16
  vadd.vi v16, v16, 3

  # 512 bytes aligned, stored and read back as four bursts each
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  vsll.vi v24, v16, 1
  vse64.v v24, (s0)
  vle64.v v8, (s0)

  # a run crossing a page boundary: one beat before it, three after
  li s1, 0x80091ff0
  vsetivli x0, 16, e32, m1, ta, ma
  vse32.v v16, (s1)
  vle32.v v1, (s1)

  # a run from an odd word: 15 words in the first burst, the last word alone
  li s2, 0x80093008
  vsetivli x0, 16, e64, m2, ta, ma
  vse64.v v24, (s2)
  vle64.v v2, (s2)

  # 256 bytes, two full bursts
  li s3, 0x80094000
  li t0, 256
  vsetvli x0, t0, e8, m4, ta, ma
  vse8.v v16, (s3)
  vle8.v v4, (s3)

  ld a0, 8(s3)
  ld a1, 0(s1)
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "axi_burst_beats 8\n"
  .ascii "axi_window 0x80090000 0x10000\n"
  .ascii "aw 0x80090000 7 4\n"
  .ascii "aw 0x80090080 7 4\n"
  .ascii "aw 0x80090100 7 4\n"
  .ascii "aw 0x80090180 7 4\n"
  .ascii "ar 0x80090000 7 4\n"
  .ascii "ar 0x80090080 7 4\n"
  .ascii "ar 0x80090100 7 4\n"
  .ascii "ar 0x80090180 7 4\n"
  .ascii "aw 0x80091ff0 0 4\n"
  .ascii "aw 0x80092000 2 4\n"
  .ascii "ar 0x80091ff0 0 4\n"
  .ascii "ar 0x80092000 2 4\n"
  .ascii "aw 0x80093008 7 4\n"
  .ascii "aw 0x80093080 0 3\n"
  .ascii "ar 0x80093008 7 4\n"
  .ascii "ar 0x80093080 0 3\n"
  .ascii "aw 0x80094000 7 4\n"
  .ascii "aw 0x80094080 7 4\n"
  .ascii "ar 0x80094000 7 4\n"
  .ascii "ar 0x80094080 7 4\n"
