# classes: int,mem,mul,fixed
# fixed-point arithmetic at every sew under each vxrm, with vxsat read back and cleared after
# every group and once left set across a rounding-mode change
#include "tb.inc"

.macro fixed_group w
  vsetvli s8, x0, e\w, m1, tu, mu
  vle\w\().v v1, (s0)
  addi s9, s0, 64
  vle\w\().v v2, (s9)
  addi s9, s0, 1024
  vle\w\().v v3, (s9)

  # saturating add and subtract
  vsaddu.vv v4, v1, v2
  vsadd.vv v5, v1, v3
  vssubu.vx v6, v1, s9
  vssub.vx v7, v3, s8
  csrr a0, vxsat
  csrwi vxsat, 0

  # averaging add and subtract
  vaaddu.vv v8, v1, v2
  vaadd.vx v9, v3, s9
  vasubu.vv v10, v2, v1
  vasub.vv v11, v3, v1

  # scaling shifts
  vssrl.vv v12, v1, v2
  vssra.vi v13, v3, 3
  vssra.vx v14, v1, a5

  # fractional multiply
  vsmul.vv v15, v1, v3
  vsmul.vx v16, v3, s9
  csrr a1, vxsat
  csrwi vxsat, 0
  vs8r.v v8, (s1)
  addi s1, s1, 512
  vs8r.v v16, (s1)
  addi s1, s1, 128
.endm

.macro clip_group w
  vsetvli s8, x0, e\w, m1, tu, mu
  vnclipu.wv v20, v2, v1
  vnclip.wi v21, v2, 5
  vnclip.wx v22, v4, a5
  vnclipu.wi v23, v4, 0
  csrr a2, vxsat
  vs4r.v v20, (s1)
  addi s1, s1, 256
.endm

  tb_start
  li s0, TCM
  li s1, TCM + 0x8000
  li a5, 3

  .irp rm, 0, 1, 2, 3
  csrwi vxrm, \rm
  fixed_group 8
  fixed_group 16
  fixed_group 32
  fixed_group 64

  # narrowing clips from each wide source
  clip_group 8
  clip_group 16
  clip_group 32
  .endr

  # vxsat stays set across a vxrm write, and vcsr carries both
  csrwi vxsat, 1
  csrwi vxrm, 2
  csrr a3, vcsr
  csrwi vcsr, 5
  csrr a4, vxrm
  csrr a4, vxsat

  # extremes: every saturating form at both ends
  vsetivli x0, 8, e64, m1, tu, mu
  la s9, extremes
  vle64.v v1, (s9)
  vsetivli x0, 16, e32, m1, tu, mu
  vsadd.vv v24, v1, v1
  vssub.vv v25, v1, v1
  vsmul.vv v26, v1, v1
  vsaddu.vi v27, v1, -1
  csrr a0, vxsat
  csrwi vxsat, 0
  vsetivli x0, 8, e32, mf2, tu, mu
  vnclip.wi v28, v1, 0
  vnclipu.wi v29, v1, 31
  csrr a0, vxsat

  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .align 6
extremes:
  .dword 0x800000007fffffff, 0x7fffffff80000000, 0xffffffff00000001, 0x0000000180000001
  .dword 0x8000000080000000, 0x7fffffff7fffffff, 0x00000000ffffffff, 0xc0000000bfffffff
  .section .tcm, "aw"
  .set n, 1
  .rept 512
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 7)
  .set n, n + 1
  .endr
