# classes: int,mem,axi,axierr
# Posted unit-stride store of four 8-beat bursts (vse16.v, vl = 256) with AWREADY and WREADY always high and
# every B 6 cycles after the last beat, so the failing burst's SLVERR arrives while later bursts are being
# offered. Every burst offered before the error is sent whole with its data, and no later one is sent: the
# bursts sent after the failing one are a prefix of the rest, each with all 8 beats strobed and its elements
# in memory, the others leave memory untouched, and FLOG_WRITTEN counts the active elements of the failing
# burst and of those sent. The first pass fails burst 0 with every element active, the second fails burst 1
# with the odd elements masked off
#include "tb.inc"

# bursts after \failed of the store at \base: a2 counts the active elements sent, a3 is 1 when masked
  .macro check_bursts base, failed, code
  li s6, \base + 128 * (\failed + 1)
  li s7, TCM + 0x4000 + 128 * (\failed + 1)
  li s8, 3 - \failed
  li s9, 1
1:
  li t6, TB_CTRL + 0x40
  sd s6, 0(t6)
  li t6, TB_CTRL + 0x70
  ld a0, 0(t6)
  beqz a0, 3f
  tb_check s9, 1, \code
  tb_check a0, 1, (\code + 1)
  li t6, TB_CTRL + 0x80
  ld a0, 0(t6)
  tb_check a0, 8, (\code + 2)
  li t1, 0
2:
  add t2, s6, t1
  lhu a0, 0(t2)
  add t2, s7, t1
  lhu a1, 0(t2)
  andi t3, t1, 2
  and t3, t3, a3
  beqz t3, 4f
  li a1, 0
  addi a2, a2, -1
4:
  tb_check_reg a0, a1, (\code + 3)
  addi t1, t1, 2
  li t3, 128
  bltu t1, t3, 2b
  addi a2, a2, 64
  j 5f
3:
  li s9, 0
  ld a0, 0(s6)
  tb_check a0, 0, (\code + 4)
  ld a0, 120(s6)
  tb_check a0, 0, (\code + 5)
5:
  addi s6, s6, 128
  addi s7, s7, 128
  addi s8, s8, -1
  bnez s8, 1b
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
  apb_write 0x004, 3
  li s11, 256
  vsetvli x0, s11, e16, m8, ta, mu
  li s0, TCM + 0x4000
  vle16.v v8, (s0)

  # burst 0 fails, every element active
  li s1, 0x90000000
  vse16.v v8, (s1)
  tb_expect_fault 1, 7, 0, 10
  apb_read a0, 0x020
  tb_expect a0, 0x671, 11
  apb_read a0, 0x024
  tb_expect a0, 0, 12
  apb_read a0, 0x028
  tb_expect a0, 0x90000000, 13
  apb_read s10, 0x030
  apb_write 0x020, 1
  li a2, 64
  li a3, 0
  check_bursts 0x90000000, 0, 20
  tb_check_reg s10, a2, 14

  # burst 1 fails, odd elements masked off
  li t1, 0x55555555
  vsetvli x0, s11, e32, m1, ta, ma
  vmv.v.x v0, t1
  vsetvli x0, s11, e16, m8, ta, mu
  li s2, 0x90001000
  vse16.v v8, (s2), v0.t
  tb_expect_fault 2, 7, 64, 30
  apb_read a0, 0x020
  tb_expect a0, 0x671, 31
  apb_read a0, 0x024
  tb_expect a0, 64, 32
  apb_read a0, 0x028
  tb_expect a0, 0x90001080, 33
  apb_read s10, 0x030
  apb_write 0x020, 1
  li a2, 32
  li a3, 2
  check_bursts 0x90001000, 1, 40
  tb_check_reg s10, a2, 34
  ld a0, 0(s2)
  ld a1, 0(s0)
  li t1, 0x0000ffff0000ffff
  and a1, a1, t1
  tb_check_reg a0, a1, 35
  apb_write 0x004, 2
  tb_finish
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tcm, "aw"
  .space 0x4000
  .set n, 1
  .rept 64
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 9)
  .set n, n + 1
  .endr
  .section .tbcfg
  .ascii "stalls 1 1\n"
  .ascii "axi_fault_latency\n"
  .ascii "latency 6 6\n"
  .ascii "region 0x90000000 0x80 slverr\n"
  .ascii "region 0x90001080 0x80 slverr\n"
  .ascii "axi_window 0x90000000 0x200 prefix\n"
  .ascii "aw 0x90000000 7 4\n"
  .ascii "aw 0x90000080 7 4\n"
  .ascii "aw 0x90000100 7 4\n"
  .ascii "aw 0x90000180 7 4\n"
  .ascii "axi_window 0x90001000 0x200 prefix\n"
  .ascii "aw 0x90001000 7 4\n"
  .ascii "aw 0x90001080 7 4\n"
  .ascii "aw 0x90001100 7 4\n"
  .ascii "aw 0x90001180 7 4\n"
