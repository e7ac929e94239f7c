# classes: int,mem,stride,ecc
# spike: no
# A strided access whose element 12 meets a double-bit error, with the watchdog budget swept across the
# cycle where the abort and the error meet, for a load (vlse64.v) and a store (vsse32.v, half of the word
# written). Every round's report agrees with the counters: a watchdog abort reports source 9, tval 0 and an
# element not above 12, sets IRQ_STATUS.WATCHDOG and counts once in ERRCNT[9]; the error reports source 5,
# element 12 and the word's address, and counts no abort. Both outcomes occur in each sweep
#include "tb.inc"

  .macro sweep_round cause, code
  apb_write 0x020, 1
  apb_write 0x00C, 0x3f
  apb_read s8, 0x064
  la t0, fault_count
  ld s4, 0(t0)
  li t0, TB_CTRL
  sd s1, 0(t0)
  li t6, TB_APB + 0x014
  sw s7, 0(t6)
  .endm

  .macro sweep_check cause, code
  apb_write 0x014, 4096
  la t0, fault_count
  ld t1, 0(t0)
  sub t1, t1, s4
  tb_expect t1, 1, \code
  addi t4, s4, 1
  andi t4, t4, 63
  slli t4, t4, 4
  la t3, fault_log
  add t3, t3, t4
  ld t4, 0(t3)
  tb_expect t4, \cause, (\code + 1)
  ld a4, 8(t3)
  apb_read a0, 0x020
  apb_read a1, 0x024
  apb_read a2, 0x028
  apb_read a3, 0x064
  sub a3, a3, s8
  apb_read a5, 0x00C
  andi a5, a5, 1
  tb_check_reg a1, a4, (\code + 2)
  li t3, (0x901 | (\cause << 4))
  bne a0, t3, 1f

  # watchdog abort
  addi s5, s5, 1
  tb_check a2, 0, (\code + 3)
  tb_check a3, 1, (\code + 4)
  tb_check a5, 1, (\code + 5)
  li t3, 12
  bleu a4, t3, 2f
  tb_check a4, 12, (\code + 6)
  j 2f
1:
  # the error's own report
  addi s6, s6, 1
  tb_check a0, (0x501 | (\cause << 4)), (\code + 7)
  tb_check a4, 12, (\code + 8)
  tb_check_reg a2, s1, (\code + 9)
  tb_check a3, 0, (\code + 10)
  tb_check a5, 0, (\code + 11)
2:
  .endm

  .macro seen_both code
  bnez s5, .Labort\@
  tb_check s5, 1, \code
.Labort\@:
  bnez s6, .Lerror\@
  tb_check s6, 1, (\code + 1)
.Lerror\@:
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
  li s11, 16
  vsetvli x0, s11, e64, m2, ta, ma
  vid.v v8
  vadd.vi v8, v8, 1
  li s0, TCM + 0x8000
  li s1, TCM + 0x8000 + 12 * 32
  li s2, 32

  # load
  li s7, 2
  li s5, 0
  li s6, 0
load_sweep:
  sweep_round 5, 10
  vsetvli x0, s11, e64, m2, ta, ma
  vlse64.v v8, (s0), s2
  sweep_check 5, 10
  addi s7, s7, 1
  li t3, 28
  bltu s7, t3, load_sweep
  seen_both 30

  # store, whose word is left partial, so the error faults
  li s0, TCM + 0x9000
  li s1, TCM + 0x9000 + 12 * 32
  li s7, 2
  li s5, 0
  li s6, 0
store_sweep:
  sweep_round 7, 40
  vsetvli x0, s11, e32, m1, ta, ma
  vsse32.v v8, (s0), s2
  sweep_check 7, 40
  addi s7, s7, 1
  li t3, 28
  bltu s7, t3, store_sweep
  seen_both 60
  li t0, TB_CTRL + 0x10
  sd x0, 0(t0)
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "watchdog_tcm\n"
  .ascii "eager\n"
  .ascii "core fault_dump 0\n"
