# classes: int,mem,axi,axierr
# Posted vse64.v of four 8-beat bursts whose burst 0 answers SLVERR while the later bursts, to a target
# that takes two beats and then holds WREADY low for good, still owe beats. The store reports its own
# fault within 16 cycles of the response with FLOG_WRITTEN covering burst 0 and the later bursts whose
# addresses were taken, instead of waiting for the owed beats. The store resumed at vstart 0 is refused in
# the quarantine that follows, within 16 cycles of becoming oldest, and a TCM store after it does not wait
# for the dead writes
#include "tb.inc"
  tb_start
  apb_write 0x004, 3
  li s10, 64
  vsetvli x0, s10, e64, m8, ta, ma
  vid.v v8
  vadd.vi v8, v8, 1
  li s0, 0x80090000

  vse64.v v8, (s0)
  tb_expect_fault 1, 7, 0, 10
  apb_read a0, 0x020
  tb_check a0, 0x671, 11
  apb_read a0, 0x028
  tb_check a0, 0x80090000, 12
  tb_axi_count a1, 0x80090080, 0x70
  tb_axi_count a2, 0x80090100, 0x70
  add a1, a1, a2
  tb_axi_count a2, 0x80090180, 0x70
  add a1, a1, a2
  addi a1, a1, 1
  slli a1, a1, 4
  apb_read a0, 0x030
  beq a0, a1, 1f
  tb_check a0, 0x7fffffff, 13
1:
  apb_write 0x020, 1

  # resumed store, refused
  vsetvli x0, s10, e64, m8, ta, ma
  csrwi vstart, 0
  vse64.v v8, (s0)
  tb_expect_fault 2, 7, 0, 20
  apb_read a0, 0x020
  tb_check a0, 0xA71, 21
  apb_read a0, 0x030
  tb_check a0, 0, 22

  # TCM store
  li s1, TCM + 0x6000
  vse64.v v8, (s1)
  fence
  ld a0, 0x1f8(s1)
  tb_check a0, 64, 30
  apb_write 0x004, 2
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "eager\n"
  .ascii "stalls 1 1\n"
  .ascii "latency 6 6\n"
  .ascii "axi_fault_latency\n"
  .ascii "refusal_from_oldest 16\n"
  .ascii "max_cycles 30000\n"
  .ascii "region 0x80090000 0x80 slverr\n"
  .ascii "region 0x80090080 0x180 hangdata\n"
