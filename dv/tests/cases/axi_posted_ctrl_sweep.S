# classes: int,mem,idx,axi,axierr
# vsuxei64.v of two elements, element 0 to AXI answering SLVERR and element 1 a full TCM word, with
# CTRL.POSTED_WRITES written by the harness 0 to 23 cycles after the store's issue, which spans its first
# AXI write, from 1 to 0 and from 0 to 1. Whatever mode the store latched, element 1 waits for element 0's
# response, so the store traps at element 0 and the TCM word is never written
#include "tb.inc"

  .macro ctrl_sweep from, count, code
  li s3, 0
1:
  apb_write 0x004, \from
  vsetivli x0, 2, e64, m1, ta, ma
  vsuxei64.v v8, (x0), v12
  la t0, fault_count
  ld t1, 0(t0)
  addi t2, s3, \count + 1
  tb_check_reg t1, t2, \code
  ld a0, 0(s1)
  tb_check a0, 0, (\code + 1)
  addi s3, s3, 1
  li t3, 24
  bltu s3, t3, 1b
  .endm

  .macro tb_check_reg ra, rb, code
  beq \ra, \rb, .Lcheckreg\@
  la t5, first_failure
  ld t6, 0(t5)
  bnez t6, .Lcheckreg\@
  li t6, \code
  sd t6, 0(t5)
.Lcheckreg\@:
  .endm

  tb_start
  vsetivli x0, 2, e64, m1, ta, ma
  vid.v v8
  vadd.vi v8, v8, 5
  li s0, 0x800c8000
  li s1, TCM + 0x5000
  vmv.v.x v12, s1
  vmv.s.x v12, s0

  ctrl_sweep 3, 0, 10
  ctrl_sweep 2, 24, 20
  apb_write 0x004, 2
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "core fault_dump 0\n"
  .ascii "eager\n"
  .ascii "stalls 1 1\n"
  .ascii "latency 20 20\n"
  .ascii "region 0x800c8000 0x8 slverr\n"
  .ascii "apb_on store 0 0x004 2\n"
  .ascii "apb_on store 1 0x004 2\n"
  .ascii "apb_on store 2 0x004 2\n"
  .ascii "apb_on store 3 0x004 2\n"
  .ascii "apb_on store 4 0x004 2\n"
  .ascii "apb_on store 5 0x004 2\n"
  .ascii "apb_on store 6 0x004 2\n"
  .ascii "apb_on store 7 0x004 2\n"
  .ascii "apb_on store 8 0x004 2\n"
  .ascii "apb_on store 9 0x004 2\n"
  .ascii "apb_on store 10 0x004 2\n"
  .ascii "apb_on store 11 0x004 2\n"
  .ascii "apb_on store 12 0x004 2\n"
  .ascii "apb_on store 13 0x004 2\n"
  .ascii "apb_on store 14 0x004 2\n"
  .ascii "apb_on store 15 0x004 2\n"
  .ascii "apb_on store 16 0x004 2\n"
  .ascii "apb_on store 17 0x004 2\n"
  .ascii "apb_on store 18 0x004 2\n"
  .ascii "apb_on store 19 0x004 2\n"
  .ascii "apb_on store 20 0x004 2\n"
  .ascii "apb_on store 21 0x004 2\n"
  .ascii "apb_on store 22 0x004 2\n"
  .ascii "apb_on store 23 0x004 2\n"
  .ascii "apb_on store 0 0x004 3\n"
  .ascii "apb_on store 1 0x004 3\n"
  .ascii "apb_on store 2 0x004 3\n"
  .ascii "apb_on store 3 0x004 3\n"
  .ascii "apb_on store 4 0x004 3\n"
  .ascii "apb_on store 5 0x004 3\n"
  .ascii "apb_on store 6 0x004 3\n"
  .ascii "apb_on store 7 0x004 3\n"
  .ascii "apb_on store 8 0x004 3\n"
  .ascii "apb_on store 9 0x004 3\n"
  .ascii "apb_on store 10 0x004 3\n"
  .ascii "apb_on store 11 0x004 3\n"
  .ascii "apb_on store 12 0x004 3\n"
  .ascii "apb_on store 13 0x004 3\n"
  .ascii "apb_on store 14 0x004 3\n"
  .ascii "apb_on store 15 0x004 3\n"
  .ascii "apb_on store 16 0x004 3\n"
  .ascii "apb_on store 17 0x004 3\n"
  .ascii "apb_on store 18 0x004 3\n"
  .ascii "apb_on store 19 0x004 3\n"
  .ascii "apb_on store 20 0x004 3\n"
  .ascii "apb_on store 21 0x004 3\n"
  .ascii "apb_on store 22 0x004 3\n"
  .ascii "apb_on store 23 0x004 3\n"
