# classes: int,mem,mul,mask
# masked arithmetic with undisturbed and agnostic policies, merges, carry operations and mask logic
#include "tb.inc"
  tb_start
  li s0, TCM
  li s1, TCM + 0x8000

  .irp w, 8, 16, 32, 64
  vsetvli s8, x0, e\w, m2, tu, mu
  vle\w\().v v2, (s0)
  addi s9, s0, 128
  vle\w\().v v4, (s9)
  vmsltu.vv v0, v2, v4
  vmv.v.i v6, 7
  vadd.vv v6, v2, v4, v0.t
  vmul.vx v6, v6, s8, v0.t
  vdivu.vv v6, v6, v4, v0.t
  vmsgt.vi v1, v2, -3
  vmand.mm v0, v0, v1
  vmax.vv v6, v6, v2, v0.t
  vsra.vi v6, v6, 2, v0.t
  vmerge.vvm v8, v2, v6, v0
  vmerge.vxm v10, v4, s8, v0
  vmerge.vim v12, v6, -9, v0
  vse\w\().v v6, (s1)
  addi s1, s1, 128
  vse\w\().v v8, (s1)
  addi s1, s1, 128
  vse\w\().v v10, (s1)
  addi s1, s1, 128
  vse\w\().v v12, (s1)
  addi s1, s1, 128
  .endr

  # carry chains: vmadc and vadc share v0
  vsetvli s8, x0, e32, m4, tu, mu
  vle32.v v4, (s0)
  addi s9, s0, 256
  vle32.v v8, (s9)
  vmadc.vv v0, v4, v8
  vadc.vvm v12, v4, v8, v0
  vmadc.vvm v1, v4, v8, v0
  vmsbc.vv v2, v4, v8
  vmv1r.v v0, v2
  vsbc.vvm v16, v4, v8, v0
  vmsbc.vxm v3, v4, s9, v0
  vadc.vim v20, v8, 7, v0
  vmadc.vi v5, v8, -1
  vs4r.v v12, (s1)
  addi s1, s1, 256
  vs4r.v v16, (s1)
  addi s1, s1, 256
  vs4r.v v20, (s1)
  addi s1, s1, 256
  vs8r.v v0, (s1)
  addi s1, s1, 512

  # mask logic at a vl that ends inside a byte
  li s8, 45
  vsetvli x0, s8, e8, m1, tu, mu
  vle8.v v1, (s0)
  vmseq.vi v2, v1, 0
  vmsne.vx v3, v1, s8
  vmsleu.vi v4, v1, 15
  vmsle.vv v5, v1, v4
  vmandn.mm v6, v3, v2
  vmnand.mm v7, v4, v5
  vmor.mm v8, v6, v7
  vmnor.mm v9, v8, v2
  vmorn.mm v10, v9, v3
  vmxor.mm v11, v10, v4
  vmxnor.mm v12, v11, v5
  vmnot.m v13, v12
  vmmv.m v14, v13
  vmclr.m v15
  vmset.m v16

  # compares of every form into v0, then used by the next masked op
  vsetivli x0, 16, e32, m1, tu, mu
  vle32.v v20, (s0)
  vmslt.vx v0, v20, s8
  vmin.vx v21, v20, s8, v0.t
  vmsgtu.vx v0, v20, s8
  vminu.vx v21, v20, s8, v0.t
  vmsle.vi v0, v20, 0
  vmaxu.vv v21, v21, v20, v0.t
  vrsub.vi v22, v21, 3, v0.t
  vand.vx v23, v22, s8, v0.t
  vor.vi v23, v22, 9, v0.t
  vxor.vv v23, v23, v20, v0.t

  # moves
  vmv.v.v v24, v20
  vmv.v.x v25, s8
  vmv.v.i v26, -16
  vsetivli x0, 5, e64, m1, ta, ma
  vmv.v.i v27, 15
  vadd.vi v24, v24, 1, v0.t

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
