# classes: int,mem,ecc,stride,seg,mask
# double-bit errors stop masked, strided, segment and whole-register accesses in mid-instruction;
# the handler clears the error and the instruction is issued again from the vstart of the trap
#include "tb.inc"

.macro inject addr
  csrr a0, vl
  li s8, \addr
  li s9, TB_CTRL
  sd s8, 0(s9)
.endm

  tb_start
  li s0, TCM + 0x6000
  li s1, TCM + 0x8000
  li s8, 0x5555555555555555
  vsetivli x0, 8, e64, m1, tu, mu
  vmv.v.x v0, s8

  # masked load at lmul 4
  inject TCM + 0x6098
  vsetvli s8, x0, e32, m4, tu, mu
  vmv.v.i v8, -1
masked:
  vle32.v v8, (s0), v0.t
  vadd.vv v12, v8, v8, v0.t

  # strided load and store
  inject TCM + 0x6310
  li s10, 48
  vsetivli x0, 24, e64, m4, tu, mu
  addi s9, s0, 0x100
stride_load:
  vlse64.v v16, (s9), s10
  inject TCM + 0x8220
  li s10, -40
  addi s9, s1, 0x400
  vsetivli x0, 24, e16, m1, tu, mu
stride_store:
  vsse16.v v16, (s9), s10

  # segment load and store: the faults land on the middle field of segment 5 and the last
  # field of segment 8
  inject TCM + 0x6440
  vsetivli x0, 12, e32, m1, tu, mu
  addi s9, s0, 0x400
segment_load:
  vlseg3e32.v v20, (s9)
  inject TCM + 0x8540
  addi s9, s1, 0x4fa
  vsetivli x0, 9, e16, m1, tu, mu
segment_store:
  vsseg4e16.v v20, (s9)

  # whole-register load with the error in its third register, and a store whose last byte
  # reaches a bad word
  inject TCM + 0x6680
  addi s9, s0, 0x600
whole_load:
  vl4re64.v v24, (s9)
  inject TCM + 0x8700
  addi s9, s1, 0x6c0
  vsetivli x0, 5, e8, m1, tu, mu
  vs1r.v v1, (s9)
  addi s9, s9, 1
whole_store:
  vs1r.v v1, (s9)

  tb_pass
  tb_handler
  .section .data
resume_table: .dword masked, stride_load, stride_store, segment_load, segment_store, whole_load, whole_store, 0
  .section .tcm, "aw"
  .space 0x6000
  .set n, 1
  .rept 512
  .dword (n * 0x0123456789abcdef) ^ (n << 3)
  .set n, n + 1
  .endr
