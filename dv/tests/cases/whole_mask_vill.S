# classes: int,mem,vtype,illegal,vstart
# whole-register loads, stores and moves with vill set and with vl = 0, resumed from a nonzero
# vstart, and mask loads and stores that depend on vl and trap while vill is set
#include "tb.inc"
  tb_start
  li s0, TCM
  li s1, TCM + 0x8000

  # vill straight from reset
  vl8re64.v v8, (s0)
  vs8r.v v8, (s1)
  vmv8r.v v16, v8
  addi s9, s0, 512
  vl4re32.v v24, (s9)
  vmv4r.v v28, v24
  vmv2r.v v2, v24
  vmv1r.v v1, v27
  addi s9, s1, 512
  vs4r.v v28, (s9)
  addi s9, s9, 256
  vs2r.v v2, (s9)
  addi s9, s9, 128
  vs1r.v v1, (s9)
  vlm.v v0, (s0)
  vsm.v v8, (s1)
  vadd.vv v3, v8, v8

  # vill from a reserved vtype
  li s8, 16
  li s9, 0x3f
  vsetvl a0, s8, s9
  addi s9, s0, 1024
  vl2re16.v v4, (s9)
  vl1re8.v v6, (s9)
  addi s9, s1, 1024
  vs2r.v v4, (s9)
  vlm.v v7, (s0)

  # vstart on whole-register accesses while vill is set
  csrwi vstart, 6
  addi s9, s0, 1536
  vl2re32.v v10, (s9)
  li s8, 40
  csrw vstart, s8
  addi s9, s1, 1536
  vs8r.v v16, (s9)
  csrwi vstart, 3
  vmv2r.v v12, v28

  # vl = 0 with a legal vtype
  vsetivli x0, 0, e32, m1, tu, mu
  li s9, TCM + 2048
  vl2re64.v v14, (s9)
  li s9, TCM + 0x8000 + 2048
  vs4r.v v12, (s9)
  vlm.v v0, (s0)
  vsm.v v8, (s9)
  vle32.v v18, (s0)
  vmv4r.v v20, v8

  # vstart counted in elements of the eew with a legal vtype
  vsetivli x0, 16, e16, m1, tu, mu
  csrwi vstart, 5
  addi s9, s0, 256
  vl4re32.v v20, (s9)
  li s8, 40
  csrw vstart, s8
  li s9, TCM + 0x8000 + 2560
  vs8r.v v8, (s9)
  csrwi vstart, 9
  vmv8r.v v24, v16

  # mask loads and stores move ceil(vl / 8) bytes and resume past them
  li s8, 17
  vsetvli x0, s8, e32, m4, tu, mu
  vlm.v v1, (s0)
  li s9, TCM + 0x8000 + 3072
  vsm.v v8, (s9)
  csrwi vstart, 2
  vlm.v v2, (s0)
  csrwi vstart, 3
  vsm.v v9, (s9)
  csrwi vstart, 30
  vsm.v v9, (s9)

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
