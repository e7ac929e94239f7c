# classes: int,mem,stride,seg,mask,misalign
# strided loads and stores with positive, negative, zero and element-misaligned strides, and unit-
# stride and strided segment accesses with two to eight fields, masked and unmasked
#include "tb.inc"

.macro strided w, stride
  vsetvli s8, x0, e\w, m2, tu, mu
  li s10, \stride
  vlse\w\().v v8, (s2), s10
  vsse\w\().v v8, (s3), s10
  addi s3, s3, 512
.endm

.macro segment nf, w, lm
  vsetvli s8, x0, e\w, \lm, tu, mu
  vlseg\nf\()e\w\().v v8, (s0)
  vadd.vi v8, v8, 1
  vsseg\nf\()e\w\().v v8, (s3)
  addi s3, s3, 1024
  addi s9, s0, 8
  vlseg\nf\()e\w\().v v16, (s9), v0.t
  vsseg\nf\()e\w\().v v16, (s3), v0.t
  addi s3, s3, 1024
.endm

  tb_start
  li s0, TCM
  li s2, TCM + 0x800
  li s3, TCM + 0x8000
  vsetvli s8, x0, e8, m1, tu, mu
  vle8.v v0, (s0)

  strided 8, 3
  strided 16, -6
  strided 32, 12
  strided 64, 24
  strided 64, -8
  strided 32, 0
  strided 8, 17

  # stride from x0 and masked strided stores
  vsetivli x0, 16, e32, m1, tu, mu
  vlse32.v v4, (s2), x0
  li s10, 40
  vsse32.v v4, (s3), s10, v0.t
  vlse32.v v5, (s3), s10, v0.t
  addi s3, s3, 1024

  # a stride that misaligns element 1
  li s10, 6
  vlse32.v v6, (s2), s10
  vsse32.v v6, (s3), s10

  # unit-stride segments
  li s3, TCM + 0xa000
  segment 2, 8, m4
  segment 3, 16, m2
  segment 4, 32, m2
  segment 5, 8, m1
  segment 6, 64, m1
  segment 7, 16, mf2
  segment 8, 32, m1

  # strided segments
  li s10, 48
  vsetivli x0, 12, e16, m1, tu, mu
  vlsseg3e16.v v20, (s2), s10
  vssseg3e16.v v20, (s3), s10
  li s10, -24
  addi s9, s3, 1024
  vsetivli x0, 8, e64, m1, tu, mu
  vlsseg2e64.v v24, (s2), s10, v0.t
  vssseg2e64.v v24, (s9), s10

  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tcm, "aw"
  .set n, 1
  .rept 512
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 7)
  .set n, n + 1
  .endr
