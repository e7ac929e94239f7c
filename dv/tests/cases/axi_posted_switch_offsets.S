# classes: int,mem,idx,axi,axierr
# spike: no
# an indexed store of two elements, element 0 to an AXI target that answers with SLVERR and
# element 1 to a full TCM word; CTRL.POSTED_WRITES is switched at every delay from 0 to 47 cycles
# after the store's setup, which takes the switch from before the store's first AXI release to
# well after it, once each way. The store traps at element 0 every time, and the TCM word is never
# written
#include "tb.inc"
  tb_start
  vsetivli x0, 2, e64, m1, ta, ma
  la s0, offsets
  vle64.v v4, (s0)
  vmv.v.i v1, 7
  li s8, 0
  li s10, TCM + 0x3000

  # posted writes switched off, then on
  li s2, 0x3
  li s3, 0x2
  jal ra, sweep
  li s2, 0x2
  li s3, 0x3
  jal ra, sweep
  apb_write 0x004, 0x2
  tb_pass

# one round per delay: CTRL starts at s2 and the harness writes s3 to it after the delay
sweep:
  mv s9, ra
  li s4, 0
1:
  li t6, TB_APB + 0x004
  sw s2, 0(t6)
  apb_write_later s4, 0x004, s3
  vsuxei64.v v1, (x0), v4
  addi s8, s8, 1

  # the trap of this round, at element 0
  la t6, fault_count
  ld t5, 0(t6)
  tb_expect_reg t5, s8, 10
  andi t5, s8, 63
  slli t5, t5, 4
  la t6, fault_log
  add t6, t6, t5
  ld t5, 0(t6)
  tb_expect t5, 7, 11
  ld t5, 8(t6)
  tb_expect t5, 0, 12

  # the switch has landed before the next round
  li s5, 200
2:
  apb_read t5, 0x004
  beq t5, s3, 3f
  addi s5, s5, -1
  bnez s5, 2b
  tb_fail 13
3:
  ld t5, 0(s10)
  li t4, 0x5A5A5A5A5A5A5A5A
  tb_expect_reg t5, t4, 14
  addi s4, s4, 1
  li t5, 48
  bltu s4, t5, 1b
  mv ra, s9
  ret

  tb_handler
  .section .data
  .align 3
resume_table: .dword 0
offsets: .dword 0x80110000, TCM + 0x3000
  .section .tcm, "aw"
  .org 0x3000
  .dword 0x5A5A5A5A5A5A5A5A
  .section .tbcfg
  .ascii "region 0x80110000 0x8 slverr\n"
  .ascii "latency 20 20\n"
  .ascii "eager\n"
