# classes: int,mem,mask,idx,stride
# a v0 producer (compare, mask logic, mask load) 0 to 6 scalar instructions ahead of a masked
# unit-stride, strided or indexed access into an otherwise empty memory queue, with the old and the
# new v0 active in alternate chunks of four elements, so an access that took its chunks from the
# old v0 would move the wrong ones
#include "tb.inc"

.macro access kind
  .if \kind == 0
  vse64.v v8, (s1), v0.t
  .elseif \kind == 1
  vlse64.v v12, (s0), s3, v0.t
  .elseif \kind == 2
  vsuxei64.v v8, (s1), v16, v0.t
  .else
  vluxei64.v v12, (s0), v16, v0.t
  .endif
.endm

# old v0 from (old), then the producer writes the new one
.macro case producer, old, gap, kind
  vlm.v v0, (\old)
  vsetvli s8, x0, e64, m4, tu, mu
  .if \producer == 0
  vmsne.vi v0, v20, 0
  .elseif \producer == 1
  vmnot.m v0, v0
  .else
  vlm.v v0, (s5)
  .endif
  .rept \gap
  nop
  .endr
  access \kind
  addi s1, s1, 8
.endm

  tb_start
  li s0, TCM
  li s1, TCM + 0x8000
  li s3, 24
  li s4, TCM + 0x4000
  li s5, TCM + 0x4040
  li t0, 32
  vsetvli x0, t0, e64, m4, tu, mu
  vle64.v v8, (s0)
  vid.v v16
  vsll.vi v16, v16, 3

  # v20 is nonzero in chunks 1, 3, 5 and 7, the same chunks as the pattern at s5
  vid.v v20
  vand.vi v20, v20, 4

  .irp producer, 0, 1, 2
  .irp gap, 0, 1, 2, 3, 4, 5, 6
  .irp kind, 0, 1, 2, 3
  case \producer, s4, \gap, \kind
  .endr
  .endr
  .endr

  # the new mask active in chunk 0 and the old one not
  li s5, TCM + 0x4000
  li s4, TCM + 0x4040
  vid.v v20
  vand.vi v20, v20, 4
  vxor.vi v20, v20, 4
  .irp producer, 0, 1, 2
  .irp gap, 0, 1, 2, 3
  .irp kind, 0, 1, 2, 3
  case \producer, s4, \gap, \kind
  .endr
  .endr
  .endr

  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tcm, "aw"
  .set n, 1
  .rept 2048
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 7)
  .set n, n + 1
  .endr
  .rept 8
  .dword 0x0f0f0f0f0f0f0f0f
  .endr
  .rept 8
  .dword 0xf0f0f0f0f0f0f0f0
  .endr
  .rept 2048
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 7)
  .set n, n + 1
  .endr
