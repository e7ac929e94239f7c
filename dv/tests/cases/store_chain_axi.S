# classes: int,mem,axi,axierr,stride,idx
# TCM stores right behind AXI stores and the other way round: unit-stride, strided and mixed scatters
# with TCM words that earlier and later stores share, the same with posted writes, and a TCM store behind
# an AXI store that fails with SLVERR. The failing store traps with nothing after it written; the TCM store
# behind it is flushed, and on its second issue it goes to another address, so a write left from the
# flushed issue stays visible in the final memory compare
#include "tb.inc"
  tb_start
  li s0, TCM
  li s1, TCM + 0xb000
  la s2, l2_buffer
  li a1, 64
  vsetvli x0, a1, e64, m8, ta, mu
  vle64.v v8, (s0)
  addi s9, s0, 512
  vle64.v v16, (s9)
  vsetivli x0, 8, e64, m1, ta, mu
  vadd.vi v1, v9, 1
  vadd.vi v2, v10, 2
  vadd.vi v3, v11, 3
  li t0, 0x6b5a3c96e10ff0a5
  vmv.v.x v0, t0
  # 64-bit offsets, even elements to the TCM region and odd ones to the L2 buffer
  vid.v v4
  vsll.vi v4, v4, 3
  sub t0, s2, s1
  vmv.v.x v5, t0
  li t1, 0xaa
  vmv.s.x v6, t1
  vmv1r.v v24, v0
  vmv1r.v v0, v6
  vadd.vv v4, v4, v5, v0.t
  vmv1r.v v0, v24

  # AXI store, then TCM stores over each other
  li a1, 64
  vsetvli x0, a1, e64, m8, ta, mu
  vse64.v v8, (s2)
  vsetivli x0, 16, e8, m1, ta, mu
  vse8.v v1, (s1)
  vsetivli x0, 8, e32, m1, ta, mu
  addi s9, s1, 4
  vse32.v v2, (s9)

  # TCM store, AXI store, TCM store over the first one's words
  vsetivli x0, 16, e16, m1, ta, mu
  addi s9, s1, 64
  vse16.v v3, (s9)
  addi s10, s2, 512
  vse16.v v1, (s10)
  vsetivli x0, 16, e8, m1, ta, mu
  addi s9, s1, 65
  vse8.v v2, (s9), v0.t

  # strided AXI store between strided TCM stores
  li t1, 12
  vsetivli x0, 8, e32, m1, ta, mu
  addi s9, s1, 128
  vsse32.v v1, (s9), t1
  addi s10, s2, 640
  vsse32.v v2, (s10), t1
  li t1, 8
  vsse32.v v3, (s9), t1

  # mixed scatters, then TCM stores over their TCM words
  vsetivli x0, 8, e64, m1, ta, mu
  addi s9, s1, 256
  vsuxei64.v v1, (s9), v4
  vsetivli x0, 16, e16, m1, ta, mu
  vse16.v v2, (s9)
  vsetivli x0, 8, e64, m1, ta, mu
  vsoxei64.v v3, (s9), v4
  vsetivli x0, 16, e8, m1, ta, mu
  addi s10, s9, 3
  vse8.v v1, (s10)

  # the same with posted writes
  apb_write 0x004, 0x3
  li a1, 64
  vsetvli x0, a1, e64, m8, ta, mu
  addi s10, s2, 1024
  vse64.v v16, (s10)
  vsetivli x0, 16, e8, m1, ta, mu
  addi s9, s1, 512
  vse8.v v1, (s9)
  addi s10, s2, 1536
  vse8.v v2, (s10)
  addi s9, s1, 514
  vse8.v v3, (s9)
  apb_write 0x004, 0x2
  fence

  # a failing AXI store with a TCM store behind it
  li s3, 0x80090000
  li s4, TCM + 0xb800
  li t0, 0
  vsetivli x0, 8, e64, m1, ta, mu
  vse64.v v1, (s3)
  slli a5, t0, 8
  add a5, a5, s4
  vsetivli x0, 16, e8, m1, ta, mu
  vse8.v v2, (a5)
  tb_expect_fault 1, 7, 0, 10

  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "region 0x80090000 0x1000 slverr\n"
  .section .l2data, "aw"
  .align 6
l2_buffer:
  .space 2048
  .section .tcm, "aw"
  .set n, 1
  .rept 128
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 5)
  .set n, n + 1
  .endr
