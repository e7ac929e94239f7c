# classes: int,mem,mask,stride,seg,idx,vstart,pmp
# accesses whose first chunk holds no active element while v0 is written by the instruction just
# before them (vmseq, vmsne, vlm), segment loads and stores with inactive segments between active
# ones, unmasked accesses from a vstart past the first chunk, and masked accesses whose first active
# element faults at a PMP region with every chunk before it empty
#include "tb.inc"
  tb_start
  li s0, TCM + 0x1000
  li s1, TCM + 0x8000
  li s2, 12
  li s3, -24

  li t0, 512
  vsetvli x0, t0, e8, m8, tu, mu
  vle8.v v24, (s0)
  vsetivli x0, 16, e32, m4, tu, mu
  li t0, 64
  vsetvli x0, t0, e32, m4, tu, mu
  vid.v v4
  vsll.vi v20, v4, 3

  # v0 from vmseq just before each access, element 40 (chunk 5) alone
  vmv.v.i v8, 0
  vmv.v.i v12, 0
  li t1, 40
  vmseq.vx v0, v4, t1
  vle32.v v8, (s0), v0.t
  vmseq.vx v0, v4, t1
  vlse32.v v12, (s0), s2, v0.t
  vmseq.vx v0, v4, t1
  vse32.v v24, (s1), v0.t
  vmseq.vx v0, v4, t1
  vsse32.v v24, (s1), s3, v0.t
  vmseq.vx v0, v4, t1
  vluxei32.v v16, (s0), v20, v0.t
  vmseq.vx v0, v4, t1
  vsuxei32.v v24, (s1), v20, v0.t

  # no active element at all
  vmsne.vv v0, v4, v4
  vle32.v v8, (s0), v0.t
  vmsne.vv v0, v4, v4
  vsse32.v v24, (s1), s2, v0.t

  # v0 from vlm, first two chunks empty
  la t2, late_mask
  vlm.v v0, (t2)
  vlse32.v v12, (s0), s3, v0.t
  vlm.v v0, (t2)
  vsuxei32.v v28, (s1), v20, v0.t
  vlm.v v0, (t2)
  vle32.v v8, (s0), v0.t

  # segments: inactive segments between active ones, in the first chunk and later
  li t0, 32
  vsetvli x0, t0, e16, m2, tu, mu
  la t2, seg_mask
  vlm.v v0, (t2)
  vlsseg3e16.v v8, (s0), s2, v0.t
  vlm.v v0, (t2)
  vssseg3e16.v v24, (s1), s3, v0.t
  vlm.v v0, (t2)
  vlseg3e16.v v14, (s0), v0.t
  vlm.v v0, (t2)
  vsseg3e16.v v24, (s1), v0.t
  vid.v v2
  li t1, 21
  vmseq.vx v0, v2, t1
  vlsseg4e16.v v16, (s0), s2, v0.t
  vmseq.vx v0, v2, t1
  vssseg4e16.v v24, (s1), s3, v0.t
  li t0, 128
  vsetvli x0, t0, e8, m2, tu, mu
  la t2, seg_mask8
  vlm.v v0, (t2)
  vlsseg2e8.v v8, (s0), s2, v0.t
  vlm.v v0, (t2)
  vssseg2e8.v v24, (s1), s2, v0.t

  # unmasked from vstart past the first chunk
  li t0, 100
  vsetvli x0, t0, e8, m8, tu, mu
  li t1, 40
  csrw vstart, t1
  vlse8.v v8, (s0), s2
  li t1, 70
  csrw vstart, t1
  vse8.v v24, (s1)
  li t0, 24
  vsetvli x0, t0, e64, m4, tu, mu
  li t2, 24
  li t1, 9
  csrw vstart, t1
  vlsseg2e64.v v8, (s0), t2
  li t1, 17
  csrw vstart, t1
  vssseg2e64.v v24, (s1), s3

  # user-mode accesses with PMP: no permission from TCM + 0x4000 to TCM + 0x4fff
  li t0, ((TCM + 0x4000) >> 2) | 0x1ff
  csrw pmpaddr0, t0
  li t0, -1
  csrw pmpaddr7, t0
  li t0, 0x1f00000000000018
  csrw pmpcfg0, t0
  li t0, 0x1800
  csrc mstatus, t0
  la t0, user
  csrw mepc, t0
  mret
user:
  li s4, TCM + 0x3f80
  li t0, 64
  vsetvli x0, t0, e32, m4, tu, mu
  vid.v v4
  li t1, 40
  vmseq.vx v0, v4, t1
  vle32.v v8, (s4), v0.t
  tb_expect_fault 1, 5, 40, 1
  li t1, 33
  vmseq.vx v0, v4, t1
  vse32.v v24, (s4), v0.t
  tb_expect_fault 2, 7, 33, 2
  li t1, 36
  vmseq.vx v0, v4, t1
  li t2, 4
  vlse32.v v12, (s4), t2, v0.t
  tb_expect_fault 3, 5, 36, 3
  li t0, 16
  vsetvli x0, t0, e32, m4, tu, mu
  li t1, 9
  vmseq.vx v0, v4, t1
  li t2, 32
  vlsseg2e32.v v8, (s4), t2, v0.t
  tb_expect_fault 4, 5, 9, 4
  tb_pass
  tb_handler

  .section .data
resume_table: .dword 0

  .section .tcm, "aw"
  .align 6
late_mask:
  .dword 0x8001000000000000, 0
seg_mask:
  .dword 0x0000000080018100
seg_mask8:
  .dword 0x8000000100000000, 0x8000000000000001
  .align 6
  .set n, 1
  .rept 8192
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 9)
  .set n, n + 1
  .endr
