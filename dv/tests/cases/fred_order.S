# classes: int,mem,fp,perm
# the sum of {1e16, 1, 1, 1, -1e16, 1, 1, 1} from a +0 scalar in FP64 RNE: in element order each
# 1 added to 1e16 rounds away (NX) and the result is 3.0, where a sum by lanes would give 6.0
# exactly; the unordered sum must give the same as the ordered one, at FP64 and widened from FP32
#include "tb.inc"

  .equ THREE, 0x4008000000000000
  .equ NX, 0x01

  .macro sum op, sew, code
  vsetivli x0, 8, e\sew, m1, ta, ma
  vle\sew\().v v8, (s0)
  fsflags x0
  \op v16, v8, v1
  frflags a0
  vsetivli x0, 1, e64, m1, ta, ma
  vmv.x.s a1, v16
  tb_check a1, THREE, \code
  tb_check a0, NX, \code + 1
  vmv.s.x v20, a0
  .endm

  tb_start
  fsrmi 0
  vsetivli x0, 1, e64, m1, ta, ma
  vmv.s.x v1, x0
  la s0, wide
  sum vfredusum.vs, 64, 1
  sum vfredosum.vs, 64, 3
  la s0, single
  sum vfwredusum.vs, 32, 5
  sum vfwredosum.vs, 32, 7
  tb_finish
  tb_handler

  .section .data
resume_table: .dword 0

  .section .tcm, "aw"
  .align 6
wide:
  .dword 0x4341c37937e08000, 0x3ff0000000000000, 0x3ff0000000000000, 0x3ff0000000000000
  .dword 0xc341c37937e08000, 0x3ff0000000000000, 0x3ff0000000000000, 0x3ff0000000000000
# 2^53 takes the place of 1e16 in the widening sums, so that adding 1 rounds in FP64 as well
single:
  .word 0x5a000000, 0x3f800000, 0x3f800000, 0x3f800000, 0xda000000, 0x3f800000, 0x3f800000, 0x3f800000
