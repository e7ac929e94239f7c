# classes: int,mem,axi,stride,axierr
# reset value and access type of every register, PSLVERR at unmapped offsets, the fault log and the counters
#include "tb.inc"
  tb_start

  # reset values
  apb_read s1, 0x000
  tb_expect s1, 0x414C5901, 1
  apb_read s1, 0x004
  tb_expect s1, 0x2, 2
  apb_read s1, 0x008
  tb_expect s1, 0x6, 3
  apb_read s1, 0x00C
  tb_expect s1, 0x0, 4
  apb_read s1, 0x010
  tb_expect s1, 0x7, 5
  apb_read s1, 0x014
  tb_expect s1, 4096, 6
  apb_read s1, 0x018
  tb_expect s1, 1024, 7
  apb_read s1, 0x020
  tb_expect s1, 0, 8
  apb_read s1, 0x024
  tb_expect s1, 0, 9
  apb_read s1, 0x028
  tb_expect s1, 0, 10
  apb_read s1, 0x02C
  tb_expect s1, 0, 11
  apb_read s1, 0x030
  tb_expect s1, 0, 12
  li s2, TB_APB + 0x040
  li s3, 11
1:
  lwu s1, 0(s2)
  tb_expect s1, 0, 13
  addi s2, s2, 4
  addi s3, s3, -1
  bnez s3, 1b
  apb_read s1, 0x080
  tb_expect s1, 0, 14
  apb_read s1, 0x084
  tb_expect s1, 0, 15
  apb_read s1, 0x08C
  tb_expect s1, 0, 16
  apb_read s1, 0x0C8
  tb_expect s1, 0, 17
  apb_read s1, 0x0D0
  tb_expect s1, 0, 18

  # the cycle counter runs from reset, and its high halves are captured by the low read
  apb_read s1, 0x0C0
  apb_read s2, 0x0C0
  bltu s1, s2, 2f
  tb_fail 19
2:
  apb_read s1, 0x0C4
  tb_expect s1, 0, 20
  apb_read s1, 0x0CC
  tb_expect s1, 0, 21
  apb_read s1, 0x0D4
  tb_expect s1, 0, 22

  # unmapped offsets complete with PSLVERR, which the harness turns into an access fault
  li s1, 0x5a5a
  li s2, TB_APB + 0x01C
  lwu s1, 0(s2)
  tb_expect_fault 1, 5, 0, 30
  tb_expect s1, 0x5a5a, 31
  sw s1, 0(s2)
  tb_expect_fault 2, 7, 0, 32
  la s2, unmapped
  li s3, 2
3:
  lwu s4, 0(s2)
  beqz s4, 4f
  li t6, TB_APB
  add s4, s4, t6
  lwu s1, 0(s4)
  sw s1, 0(s4)
  addi s3, s3, 2
  addi s2, s2, 4
  la t6, fault_count
  ld t5, 0(t6)
  beq t5, s3, 3b
  tb_fail 33
4:

  # writes to read-only registers are ignored without an error
  la s2, read_only
5:
  lwu s4, 0(s2)
  beqz s4, 6f
  li t6, TB_APB
  add s4, s4, t6
  lwu s1, 0(s4)
  li t5, -1
  sw t5, 0(s4)
  lwu s6, 0(s4)
  beq s1, s6, 7f
  tb_fail 34
7:
  addi s2, s2, 4
  j 5b
6:
  la t6, fault_count
  ld t5, 0(t6)
  beq t5, s3, 8f
  tb_fail 35
8:
  apb_write 0x000, 0
  apb_read s1, 0x000
  tb_expect s1, 0x414C5901, 36
  apb_write 0x020, 0xfffffffe
  apb_read s1, 0x020
  tb_expect s1, 0, 37

  # read-write registers
  apb_write 0x004, 0x1
  apb_read s1, 0x004
  tb_expect s1, 0x1, 40
  apb_write 0x004, 0x3
  apb_read s1, 0x004
  tb_expect s1, 0x3, 41
  apb_write 0x004, 0x2
  apb_read s1, 0x004
  tb_expect s1, 0x2, 42
  apb_write 0x010, 0x3f
  apb_read s1, 0x010
  tb_expect s1, 0x3f, 43
  apb_write 0x010, 0x0
  apb_read s1, 0x010
  tb_expect s1, 0x0, 44
  apb_write 0x010, 0x7
  apb_write 0x014, 1000
  apb_read s1, 0x014
  tb_expect s1, 1000, 45
  apb_write 0x014, 4096
  apb_write 0x018, 2000
  apb_read s1, 0x018
  tb_expect s1, 2000, 46
  apb_write 0x018, 1024
  apb_read s1, 0x018
  tb_expect s1, 1024, 47

  # byte strobes of narrow stores apply to RW fields
  apb_write 0x014, 0x1000
  li t6, TB_APB + 0x014
  li t5, 0x34
  sb t5, 0(t6)
  apb_read s1, 0x014
  tb_expect s1, 0x1034, 48
  li t6, TB_APB + 0x015
  li t5, 0x22
  sb t5, 0(t6)
  apb_read s1, 0x014
  tb_expect s1, 0x2234, 49
  li t6, TB_APB + 0x016
  sh x0, 0(t6)
  apb_read s1, 0x014
  tb_expect s1, 0x2234, 50
  apb_write 0x014, 4096
  li t6, TB_APB + 0x005
  li t5, 0xff
  sb t5, 0(t6)
  apb_read s1, 0x004
  tb_expect s1, 0x2, 51
  li t6, TB_APB + 0x004
  li t5, 0x3
  sb t5, 0(t6)
  apb_read s1, 0x004
  tb_expect s1, 0x3, 52
  apb_write 0x004, 0x2

  # one SLVERR element fills the fault log, counts and sets AXI_ERROR
  vsetivli x0, 4, e64, m1, ta, ma
  li s5, 0x80090000
  li s6, 16
  vlse64.v v1, (s5), s6
  tb_expect_fault 25, 5, 2, 150
  apb_read s1, 0x00C
  tb_expect s1, 0x10, 151
  apb_read s1, 0x020
  tb_expect s1, 0x651, 152
  apb_read s1, 0x024
  tb_expect s1, 2, 153
  apb_read s1, 0x028
  tb_expect s1, 0x80090020, 154
  apb_read s1, 0x02C
  tb_expect s1, 0, 155
  apb_read s1, 0x030
  tb_expect s1, 0, 156
  apb_read s1, 0x040 + 4 * 6
  tb_expect s1, 1, 157
  apb_read s1, 0x040 + 4 * 7
  tb_expect s1, 0, 158
  apb_read s1, 0x008
  tb_expect s1, 0x6, 159

  # a second fault leaves the log alone
  li s5, 0x80090010
  vlse64.v v1, (s5), s6
  tb_expect_fault 26, 5, 1, 160
  apb_read s1, 0x024
  tb_expect s1, 2, 161
  apb_read s1, 0x028
  tb_expect s1, 0x80090020, 162
  apb_read s1, 0x040 + 4 * 6
  tb_expect s1, 2, 163

  # clearing: W1C status, log valid bit, error and latency counters
  apb_write 0x00C, 0x0
  apb_read s1, 0x00C
  tb_expect s1, 0x10, 70
  apb_write 0x00C, 0x2f
  apb_read s1, 0x00C
  tb_expect s1, 0x10, 71
  apb_write 0x00C, 0x10
  apb_read s1, 0x00C
  tb_expect s1, 0x0, 72
  apb_write 0x020, 0x0
  apb_read s1, 0x020
  tb_expect s1, 0x651, 73
  apb_write 0x020, 0x1
  apb_read s1, 0x020
  tb_expect s1, 0, 74
  apb_read s1, 0x024
  tb_expect s1, 0, 75
  apb_read s1, 0x028
  tb_expect s1, 0, 76
  apb_read s1, 0x02C
  tb_expect s1, 0, 77
  apb_write 0x040 + 4 * 6, 0x0
  apb_read s1, 0x040 + 4 * 6
  tb_expect s1, 0, 78
  apb_write 0x08C, 0x5
  apb_read s1, 0x08C
  tb_expect s1, 0, 79
  apb_write 0x088, 0x5
  apb_read s1, 0x088
  tb_expect s1, 0, 80

  # performance counters: a write to CYCLE_LO clears all three, PERF_EN stops them
  apb_write 0x0C0, 0
  apb_read s1, 0x0C0
  li t6, 200
  bltu s1, t6, 9f
  tb_fail 90
9:
  apb_read s1, 0x0D0
  tb_expect s1, 0, 91
  vsetivli x0, 8, e32, m1, ta, ma
  vmv.v.i v2, 3
  vadd.vi v3, v2, 4
  vadd.vv v4, v3, v2
  vsetivli x0, 4, e64, m1, ta, ma
  apb_read s1, 0x0D0
  tb_expect s1, 5, 92
  apb_read s1, 0x0C0
  apb_read s1, 0x0D4
  tb_expect s1, 0, 93
  apb_write 0x004, 0x0
  apb_read s1, 0x0C0
  vadd.vi v5, v2, 1
  vadd.vi v6, v2, 2
  apb_read s2, 0x0C0
  beq s1, s2, 10f
  tb_fail 95
10:
  apb_read s1, 0x0D0
  tb_expect s1, 5, 96
  apb_write 0x004, 0x2
  apb_read s1, 0x0C0
  apb_read s2, 0x0C0
  bltu s1, s2, 11f
  tb_fail 97
11:
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .align 2
unmapped: .word 0x034, 0x038, 0x03C, 0x06C, 0x07C, 0x090, 0x0BC, 0x0D8, 0x100, 0x800, 0xFFC, 0
read_only: .word 0x008, 0x024, 0x028, 0x02C, 0x030, 0x0C4, 0x0CC, 0x0D4, 0
  .section .tbcfg
  .ascii "region 0x80090020 0x10 slverr\n"
  .ascii "traffic 0\n"
