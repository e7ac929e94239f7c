# classes: int,mem,axi,axierr
# spike: no
# posted writes: the first burst of each store fails while the later ones are formed; the later bursts
# that are still sent keep the shapes of the burst rule, and the fault log names the first burst
#include "tb.inc"

  .macro store_case base, elem, written, code
  apb_write 0x020, 1
  li s2, \base
  vse16.v v8, (s2)
  apb_read s1, 0x020
  tb_check s1, 0x671, \code
  apb_read s1, 0x024
  tb_check s1, \elem, \code + 1
  apb_read s1, 0x028
  tb_check s1, \base, \code + 2
  apb_read s1, 0x030
  li t5, \written
  bgeu s1, t5, .Lwritten\@
  tb_fail \code + 3
.Lwritten\@:
  fence
  .endm

  tb_start
  apb_write 0x004, 0x3
  li t0, 255
  vsetvli x0, t0, e16, m8, ta, ma
  vid.v v8

  # 255 halfwords from a word with an odd index: bursts of 15, 16, 16, 16 words and a last of 1
  store_case 0x800e08d8, 0, 60, 10
  store_case 0x800e18d8, 0, 60, 20
  store_case 0x800e28d8, 0, 60, 30
  store_case 0x800e38d8, 0, 60, 40
  apb_write 0x004, 0x2
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "latency 6 30\n"
  .ascii "region 0x800e08d0 0x10 slverr\n"
  .ascii "region 0x800e18d0 0x10 slverr\n"
  .ascii "region 0x800e28d0 0x10 slverr\n"
  .ascii "region 0x800e38d0 0x10 slverr\n"
  .ascii "axi_window 0x800e0000 0x1000 prefix\n"
  .ascii "aw 0x800e08d8 7 4\n"
  .ascii "aw 0x800e0950 7 4\n"
  .ascii "aw 0x800e09d0 7 4\n"
  .ascii "aw 0x800e0a50 7 4\n"
  .ascii "aw 0x800e0ad0 0 3\n"
  .ascii "axi_window 0x800e1000 0x1000 prefix\n"
  .ascii "aw 0x800e18d8 7 4\n"
  .ascii "aw 0x800e1950 7 4\n"
  .ascii "aw 0x800e19d0 7 4\n"
  .ascii "aw 0x800e1a50 7 4\n"
  .ascii "aw 0x800e1ad0 0 3\n"
  .ascii "axi_window 0x800e2000 0x1000 prefix\n"
  .ascii "aw 0x800e28d8 7 4\n"
  .ascii "aw 0x800e2950 7 4\n"
  .ascii "aw 0x800e29d0 7 4\n"
  .ascii "aw 0x800e2a50 7 4\n"
  .ascii "aw 0x800e2ad0 0 3\n"
  .ascii "axi_window 0x800e3000 0x1000 prefix\n"
  .ascii "aw 0x800e38d8 7 4\n"
  .ascii "aw 0x800e3950 7 4\n"
  .ascii "aw 0x800e39d0 7 4\n"
  .ascii "aw 0x800e3a50 7 4\n"
  .ascii "aw 0x800e3ad0 0 3\n"
