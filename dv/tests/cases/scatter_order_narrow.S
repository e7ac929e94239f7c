# classes: int,mem,idx,mask,perm
# ordered and unordered scatters of every width whose elements meet on one address, one word or one
# bank, and segment scatters over the bank boundary, under subordinate traffic
#include "tb.inc"
  tb_start
  li s1, TCM + 0x8000
  li s2, TCM
  li a1, 64
  vsetvli x0, a1, e64, m8, ta, mu
  vle64.v v8, (s2)

  # one address, every width
  li a1, 32
  vsetvli x0, a1, e8, m1, ta, mu
  vmv.v.i v16, 0
  vsoxei8.v v8, (s1), v16
  vsuxei8.v v9, (s1), v16
  vsetvli x0, a1, e16, m1, ta, mu
  vmv.v.i v16, 0
  vsoxei16.v v8, (s1), v16
  vsetvli x0, a1, e32, m2, ta, mu
  vmv.v.i v16, 0
  vsoxei32.v v8, (s1), v16
  vsetvli x0, a1, e64, m4, ta, mu
  vmv.v.i v16, 0
  vsoxei64.v v8, (s1), v16

  # one word, bytes in reverse order
  li a1, 64
  vsetvli x0, a1, e8, m1, ta, mu
  vid.v v16
  vrsub.vi v16, v16, 7
  vand.vi v16, v16, 7
  vsoxei8.v v10, (s1), v16
  vsuxei8.v v11, (s1), v16

  # one bank, distinct words, descending
  li a1, 48
  vsetvli x0, a1, e16, m2, ta, mu
  vid.v v16
  vrsub.vx v16, v16, a1
  vsll.vi v16, v16, 6
  vsoxei16.v v12, (s1), v16
  vsuxei16.v v14, (s1), v16

  # masked, the active elements alternate between two words of one bank
  li a1, 64
  vsetvli x0, a1, e32, m4, ta, mu
  vid.v v16
  vand.vi v16, v16, 1
  vsll.vi v16, v16, 6
  li t0, 0x5a5a5a5a
  vsetivli x0, 2, e32, m1, ta, mu
  vmv.v.x v0, t0
  vsetvli x0, a1, e32, m4, ta, mu
  vsoxei32.v v8, (s1), v16, v0.t

  # segments of 12 bytes starting 4 bytes before a word boundary
  li a1, 16
  vsetvli x0, a1, e32, m1, ta, mu
  vid.v v16
  vsll.vi v16, v16, 6
  vadd.vi v16, v16, 4
  vsoxseg3ei32.v v8, (s1), v16
  vsuxseg3ei32.v v11, (s1), v16

  # 64-bit indices, ordered, every element in its own bank and then all in bank 3
  li a1, 8
  vsetvli x0, a1, e64, m1, ta, mu
  vid.v v16
  vsll.vi v16, v16, 3
  vsoxei64.v v9, (s1), v16
  vsll.vi v16, v16, 3
  li t0, 24
  vadd.vx v16, v16, t0
  vsoxei64.v v10, (s1), v16

  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
