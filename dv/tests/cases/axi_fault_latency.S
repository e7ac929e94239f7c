# classes: int,mem,idx,stride,axi,axierr
# spike: no
# AXI error faults reported within 16 cycles of the later of the error response and becoming oldest,
# measured by the harness at the ports: a strided load whose element 2 fails while the reads of its
# later elements are still out at a slow target, an indexed load whose element 0 fails while the read
# of element 1 waits on a target that never answers, and a posted store whose first burst fails while
# its later bursts are out
#include "tb.inc"
  tb_start
  apb_write 0x018, 400

  # strided: element 2 fails, elements 3 to 7 are out
  vsetivli x0, 8, e64, m1, ta, ma
  li s0, 0x80170000
  li s1, 0x40
  vlse64.v v1, (s0), s1
  tb_expect_fault 1, 5, 2, 10

  # indexed: element 0 fails, element 1 hangs
  vsetivli x0, 2, e64, m1, ta, ma
  la s2, offsets
  vle64.v v4, (s2)
  li s0, 0x80180000
  vluxei64.v v2, (s0), v4
  tb_expect_fault 2, 5, 0, 20
  tb_release 0x80190000
  tb_wait_quarantine 1000, 21

  # posted store: the first burst fails, three more are out
  apb_write 0x004, 0x3
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  vid.v v8
  li s0, 0x801a0000
  vse64.v v8, (s0)
  tb_expect_fault 3, 7, 0, 30
  fence
  apb_write 0x004, 0x2
  tb_finish
  tb_handler
  .section .data
  .align 3
resume_table: .dword 0
offsets: .dword 0, 0x10000
  .section .tbcfg
  .ascii "axi_fault_latency\n"
  .ascii "latency 40 60\n"
  .ascii "region 0x80170080 0x10 slverr\n"
  .ascii "region 0x80180000 0x10 slverr\n"
  .ascii "region 0x80190000 0x1000 hang\n"
  .ascii "region 0x801a0000 0x10 slverr\n"
