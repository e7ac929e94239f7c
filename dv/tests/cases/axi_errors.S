# classes: int,mem,axi,stride,idx,axierr
# SLVERR and DECERR on loads fault at the first element of the first failing beat or element, and on
# stores at the first element of the failing burst or element, with nothing after it written
#include "tb.inc"
  tb_start
  apb_write 0x020, 1

  # unit-stride loads
  vsetivli x0, 8, e64, m1, ta, ma
  vmv.v.i v1, 1
  li s5, 0x80090000
  vle64.v v1, (s5)
  tb_expect_fault 1, 5, 4, 10
  tb_expect_flog 0x651, 4, 0x80090020, 11
  vsetivli x0, 16, e32, m1, ta, ma
  vmv.v.i v2, 2
  li s5, 0x80091000
  vle32.v v2, (s5)
  tb_expect_fault 2, 5, 4, 12
  tb_expect_flog 0x751, 4, 0x80091010, 13
  vsetivli x0, 8, e64, m1, ta, ma
  vmv.v.i v3, 3
  li s5, 0x80092008
  vle64.v v3, (s5)
  tb_expect_fault 3, 5, 5, 14
  tb_expect_flog 0x651, 5, 0x80092030, 15
  li t6, 64
  vsetvli x0, t6, e8, m1, ta, ma
  vmv.v.i v4, 4
  li s5, 0x80093000
  vle8.v v4, (s5)
  tb_expect_fault 4, 5, 48, 16
  tb_expect_flog 0x751, 48, 0x80093030, 17

  # strided and indexed loads
  vsetivli x0, 8, e32, m1, ta, ma
  vmv.v.i v5, 5
  li s5, 0x80090100
  li s6, 12
  vlse32.v v5, (s5), s6
  tb_expect_fault 5, 5, 3, 20
  tb_expect_flog 0x651, 3, 0x80090124, 21
  vsetivli x0, 8, e64, m1, ta, ma
  la s6, offsets
  vle64.v v6, (s6)
  vmv.v.i v7, 7
  li s5, 0x80094000
  vluxei64.v v7, (s5), v6
  tb_expect_fault 6, 5, 5, 22
  tb_expect_flog 0x751, 5, 0x80094300, 23

  # unit-stride store: bursts 0 and 1 are written, burst 2 fails and its 16 elements may have been
  # written, burst 3 is never sent
  li t6, 64
  vsetvli x0, t6, e64, m8, ta, ma
  vid.v v8
  vadd.vi v8, v8, 1
  li s5, 0x800A0000
  vse64.v v8, (s5)
  tb_expect_fault 7, 7, 32, 30
  apb_read s1, 0x030
  tb_expect s1, 16, 32
  tb_expect_flog 0x671, 32, 0x800A0100, 31
  ld s1, 248(s5)
  tb_expect s1, 32, 33
  ld s1, 384(s5)
  tb_expect s1, 0, 34

  # strided and indexed stores
  vsetivli x0, 8, e32, m1, ta, ma
  vid.v v10
  vadd.vi v10, v10, 1
  li s5, 0x800A1000
  li s6, 8
  vsse32.v v10, (s5), s6
  tb_expect_fault 8, 7, 5, 35
  tb_expect_flog 0x771, 5, 0x800A1028, 36
  lw s1, 32(s5)
  tb_expect s1, 5, 37
  lw s1, 48(s5)
  tb_expect s1, 0, 38
  vsetivli x0, 8, e64, m1, ta, ma
  li s5, 0x80094000
  vsuxei64.v v8, (s5), v6
  tb_expect_fault 9, 7, 5, 39
  tb_expect_flog 0x771, 5, 0x80094300, 40
  ld s1, 0x600(s5)
  tb_expect s1, 0, 41
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .align 3
offsets: .dword 0x000, 0x100, 0x080, 0x200, 0x008, 0x300, 0x600, 0x010
  .section .tbcfg
  .ascii "region 0x80090020 0x10 slverr\n"
  .ascii "region 0x80091010 0x10 decerr\n"
  .ascii "region 0x80092030 0x10 slverr\n"
  .ascii "region 0x80093030 0x10 decerr\n"
  .ascii "region 0x80090124 0x4 slverr\n"
  .ascii "region 0x80094300 0x8 decerr\n"
  .ascii "region 0x800A0100 0x80 slverr\n"
  .ascii "region 0x800A1028 0x4 decerr\n"
