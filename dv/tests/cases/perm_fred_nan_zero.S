# classes: int,mem,fp,perm,mask
# ordered and unordered FP sums over NaN and -0.0 operands at FP32 and FP64 under every rounding mode,
# with NaNs masked off, NaN and signed-zero scalars, and fflags read back after each group
#include "tb.inc"

  .macro sums width, count
  vsetivli x0, \count, e\width, m1, ta, mu
  vfredosum.vs v16, v8, v1
  vfredosum.vs v17, v8, v2
  vfredosum.vs v18, v8, v3
  vfredosum.vs v19, v8, v4
  vfredosum.vs v20, v8, v1, v0.t
  vfredosum.vs v21, v8, v4, v0.t
  vfredusum.vs v22, v8, v2
  vfredusum.vs v23, v8, v3, v0.t
  vfredmin.vs v24, v8, v3
  vfredmax.vs v25, v8, v2, v0.t
  frflags a0
  fsflags x0
  .endm

  tb_start
  la s1, vectors
  vsetivli x0, 8, e64, m1, ta, ma
  vle64.v v1, (s1)
  addi t0, s1, 64
  vle64.v v0, (t0)

  li s2, 0
rounding:
  fsrm s2

  # FP64 rows, then the same rows read as FP32 with the mask of the second row
  vsetivli x0, 8, e64, m1, ta, ma
  vle64.v v2, (s1)
  vslidedown.vi v2, v2, 1
  vslidedown.vi v3, v2, 1
  vslidedown.vi v4, v3, 1
  la s3, rows
  li s4, 6
row:
  vsetivli x0, 8, e64, m1, ta, ma
  vle64.v v8, (s3)
  sums 64, 8
  sums 64, 5
  la t0, singles
  vsetivli x0, 16, e32, m1, ta, ma
  vle32.v v1, (t0)
  vslidedown.vi v2, v1, 1
  vslidedown.vi v3, v1, 2
  vslidedown.vi v4, v1, 3
  vle32.v v8, (s3)
  sums 32, 16
  addi t0, s3, 8
  vle32.v v8, (t0)
  sums 32, 13
  vsetivli x0, 8, e64, m1, ta, ma
  vle64.v v1, (s1)
  vslidedown.vi v2, v1, 1
  vslidedown.vi v3, v1, 2
  vslidedown.vi v4, v1, 3
  addi s3, s3, 64
  addi s4, s4, -1
  bnez s4, row

  addi s2, s2, 1
  li t0, 5
  blt s2, t0, rounding
  fsrmi 0
  tb_pass
  tb_handler

  .section .data
resume_table: .dword 0

  .section .tcm, "aw"
  .align 6
# scalars +0, -0, quiet NaN with payload, signaling NaN, then the mask row
vectors:
  .dword 0x0000000000000000, 0x8000000000000000, 0x7ff800000000beef, 0x7ff0000000000001
  .dword 0, 0, 0, 0
  .dword 0x00000000000055aa, 0, 0, 0, 0, 0, 0, 0
singles:
  .word 0x00000000, 0x80000000, 0x7fc0beef, 0x7f800001, 0, 0, 0, 0
  .word 0, 0, 0, 0, 0, 0, 0, 0
rows:
  .dword 0x8000000000000000, 0x8000000000000000, 0x8000000000000000, 0x8000000000000000
  .dword 0x8000000000000000, 0x8000000000000000, 0x8000000000000000, 0x8000000000000000
  .dword 0x8000000000000000, 0x7ff8000000000000, 0x8000000000000000, 0x3ff0000000000000
  .dword 0x8000000000000000, 0xbff0000000000000, 0x8000000000000000, 0x8000000000000000
  .dword 0x8000000000000000, 0x7ff0000000000001, 0x8000000000000000, 0x8000000000000000
  .dword 0x7ff8000000000123, 0x8000000000000000, 0x8000000000000000, 0x8000000000000000
  .dword 0x3ff0000000000000, 0xbff0000000000000, 0x8000000000000000, 0x0000000000000000
  .dword 0x7fefffffffffffff, 0x7fefffffffffffff, 0xffefffffffffffff, 0x8000000000000001
  .dword 0x8000000000000000, 0xfff8000000000000, 0x8000000000000000, 0x7ff0000000000000
  .dword 0xfff0000000000000, 0x8000000000000000, 0x8000000000000000, 0x8000000000000000
  .dword 0x0000000000000001, 0x8000000000000001, 0x8000000000000000, 0x0010000000000000
  .dword 0x8010000000000000, 0x7ff4000000000000, 0x8000000000000000, 0x8000000000000000
