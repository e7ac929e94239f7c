# classes: int,mem,axi,axierr,mask
# unit-stride AXI loads whose groups do not start on a word, with SLVERR on a beat that holds a shared
# word: the load faults at the first active element of the failing beat, which is the tail copy's element,
# the repeat's element when the tail copy is masked off, or the element of the even word before a shared
# odd word; a load resumed at the tail copy's element starts its run at the shared word
#include "tb.inc"
  tb_start
  la s8, masks

  # both copies of word 0x20 active
  li s0, 0x80730004
  li t0, 32
  vsetvli x0, t0, e32, m2, ta, ma
  vle32.v v16, (s0)
  tb_expect_fault 1, 5, 7, 1
  apb_read s1, 0x020
  tb_expect s1, 0x651, 2
  apb_read s1, 0x024
  tb_expect s1, 7, 3
  apb_read s1, 0x028
  tb_check s1, 0x80730020, 4
  apb_read s1, 0x030
  tb_check s1, 0, 5
  apb_write 0x020, 1

  # element 7 off, the beat holds only the repeat of word 0x120
  ld t1, 0(s8)
  vsetivli x0, 1, e64, m1, ta, ma
  vmv.s.x v0, t1
  li s0, 0x80731104
  li t0, 32
  vsetvli x0, t0, e32, m2, ta, mu
  vle32.v v16, (s0), v0.t
  tb_expect_fault 2, 5, 8, 6
  apb_read s1, 0x020
  tb_expect s1, 0x651, 7
  apb_read s1, 0x024
  tb_expect s1, 8, 8
  apb_read s1, 0x028
  tb_check s1, 0x80731124, 9
  apb_write 0x020, 1

  # the failing beat holds word 0x220 and the shared word 0x228
  li s0, 0x8073220c
  li t0, 32
  vsetvli x0, t0, e32, m2, ta, ma
  vle32.v v16, (s0)
  tb_expect_fault 3, 5, 5, 10
  apb_read s1, 0x020
  tb_expect s1, 0x651, 11
  apb_read s1, 0x024
  tb_expect s1, 5, 12
  apb_read s1, 0x028
  tb_check s1, 0x80732220, 13
  apb_write 0x020, 1

  # resumed at element 7 where nothing fails
  li s0, 0x80733004
  li t0, 32
  vsetvli x0, t0, e32, m2, ta, ma
  li t1, 7
  csrw vstart, t1
  vle32.v v16, (s0)
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .align 3
masks:
  .dword 0xffffff7f
  .section .tbcfg
  .ascii "region 0x80730020 0x10 slverr\n"
  .ascii "region 0x80731120 0x10 slverr\n"
  .ascii "region 0x80732220 0x10 slverr\n"
  .ascii "axi_window 0x80730000 0x1000 prefix\n"
  .ascii "ar 0x80730004 0 2\n"
  .ascii "ar 0x80730008 7 4\n"
  .ascii "ar 0x80730080 0 2\n"
  .ascii "axi_window 0x80731000 0x1000 prefix\n"
  .ascii "ar 0x80731104 0 2\n"
  .ascii "ar 0x80731108 1 4\n"
  .ascii "ar 0x80731124 0 2\n"
  .ascii "ar 0x80731128 5 4\n"
  .ascii "ar 0x80731180 0 2\n"
  .ascii "axi_window 0x80732000 0x1000 prefix\n"
  .ascii "ar 0x8073220c 0 2\n"
  .ascii "ar 0x80732210 7 4\n"
  .ascii "ar 0x80732288 0 2\n"
  .ascii "axi_window 0x80733000 0x1000\n"
  .ascii "ar 0x80733020 5 4\n"
  .ascii "ar 0x80733080 0 2\n"
