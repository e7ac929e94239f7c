# classes: int,mem,idx,perm
# ordered and unordered scatters at SEW 8, 16 and 32 with 32 elements on one address, in one word, in
# distinct words of one bank, at a stride of 40 bytes and at pseudo-random offsets, under subordinate
# traffic
#include "tb.inc"

# index patterns at EEW 16 into v16, offsets aligned to \bytes
  .macro indices pattern, shift
  li a2, 32
  vsetvli x0, a2, e16, m1, ta, mu
  .ifc \pattern, one
  vmv.v.i v16, 0
  .endif
  .ifc \pattern, word
  vid.v v16
  vsll.vi v16, v16, \shift
  vand.vi v16, v16, 7
  .endif
  .ifc \pattern, bank
  vid.v v16
  vrsub.vx v16, v16, a2
  vsll.vi v16, v16, 6
  .endif
  .ifc \pattern, stride
  vid.v v16
  li t0, 40
  vmul.vx v16, v16, t0
  .endif
  .ifc \pattern, random
  vid.v v16
  li t0, 0x9e37
  vmul.vx v16, v16, t0
  vsrl.vi v17, v16, 5
  vxor.vv v16, v16, v17
  li t0, 0x3fff & ~((1 << \shift) - 1)
  vand.vx v16, v16, t0
  .endif
  .endm

# both forms of one pattern at one width
  .macro scatter pattern, sew, shift, lmul
  indices \pattern, \shift
  vsetvli x0, a2, e\sew, \lmul, ta, mu
  vsoxei16.v v8, (s1), v16
  vsuxei16.v v12, (s1), v16
  .endm

  tb_start
  li s0, TCM
  li s1, TCM + 0x8000
  li a1, 64
  vsetvli x0, a1, e64, m8, ta, mu
  vle64.v v8, (s0)
  .irp pattern, one, word, bank, stride, random
  scatter \pattern, 8, 0, m1
  scatter \pattern, 16, 1, m1
  scatter \pattern, 32, 2, m2
  .endr

  # the ordered form under a mask, every other element
  vsetvli x0, a2, e8, m1, ta, mu
  li t0, 0x55555555
  vsetivli x0, 1, e32, m1, ta, mu
  vmv.s.x v0, t0
  indices bank, 0
  vsetvli x0, a2, e8, m1, ta, mu
  vsoxei16.v v10, (s1), v16, v0.t
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tcm, "aw"
  .set n, 1
  .rept 512
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 19)
  .set n, n + 1
  .endr
