# classes: int,mem,stride,fp,axi,axierr
# spike: no
# The filed strided load (vlse8.v, e8 m8, vl 440, stride 8) cut at element 0 by SLVERR behind an older
# instruction that is still running: an AXI load of 440 bytes, unit-stride in one round and strided in
# another, and an ordered FP sum (vfredosum.vs, SEW 64, LMUL 8) over 64 elements and over 1 to 12
# elements, which leaves the cut load not yet oldest when the R beat of element 0 returns, or lets it
# become oldest shortly before or after that beat. Each trap (cause 5, vstart 0,
# FLOG SOURCE 6) must be on the result channel within 16 cycles of the later of that beat and the
# older instruction's result, with the target answering every read 8, 20 and 30 cycles after its
# address
#include "tb.inc"

  .macro behind_sum length, count, code, base
  li s4, \length
  vsetvli x0, s4, e64, m8, ta, ma
  vfredosum.vs v1, v24, v2
  vsetvli x0, s2, e8, m8, ta, ma
  vlse8.v v8, (s0), s3
  tb_expect_fault \count, 5, 0, \code
  tb_expect_flog 0x651, 0, \base, (\code + 1)
  tb_wait_quarantine 1000, (\code + 2)
  .endm

  .macro cut_round base, count, code
  li s2, 440
  vsetvli x0, s2, e8, m8, ta, ma
  li s0, \base
  li s1, \base + 0x1000
  li s3, 8
  vle8.v v16, (s1)
  vlse8.v v8, (s0), s3
  tb_expect_fault \count, 5, 0, \code
  tb_expect_flog 0x651, 0, \base, (\code + 1)
  tb_wait_quarantine 1000, (\code + 2)
  vmv.x.s a0, v16
  tb_expect a0, 0x5a, (\code + 3)

  li s4, 4
  vlse8.v v16, (s1), s4
  vlse8.v v8, (s0), s3
  tb_expect_fault (\count + 1), 5, 0, (\code + 4)
  tb_expect_flog 0x651, 0, \base, (\code + 5)
  tb_wait_quarantine 1000, (\code + 6)
  vmv.x.s a0, v16
  tb_expect a0, 0x5a, (\code + 7)

  behind_sum 64, (\count + 2), (\code + 8), \base
  .irp n, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12
  behind_sum \n, (\count + 2 + \n), (\code + 8 + 3 * \n), \base
  .endr
  .endm

  tb_start
  li t0, 0x5a
  li t3, 0x90001100
  sb t0, 0(t3)
  li t3, 0x90101100
  sb t0, 0(t3)
  li t3, 0x90201100
  sb t0, 0(t3)
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  vid.v v24
  vfcvt.f.xu.v v24, v24
  vsetivli x0, 1, e64, m1, ta, ma
  vmv.v.i v2, 0
  cut_round 0x90000100, 1, 100
  cut_round 0x90100100, 16, 200
  cut_round 0x90200100, 31, 300
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "fault_detection\n"
  .ascii "eager\n"
  .ascii "stalls 1 1\n"
  .ascii "latency 8 8\n"
  .ascii "latency_range 0x90100000 0x2000 20 20\n"
  .ascii "latency_range 0x90200000 0x2000 30 30\n"
  .ascii "region 0x90000100 0x1 slverr\n"
  .ascii "region 0x90100100 0x1 slverr\n"
  .ascii "region 0x90200100 0x1 slverr\n"
