# classes: int,mem,axi,axierr,illegal
# spike: no
# Two traps close together while a cut AXI load's abandoned reads are still owed by the target. A
# vle64.v of 512 bytes (SEW 64, LMUL 8) gets SLVERR on its first beat with its later bursts taken and
# traps, the handler skips it, and after 0 to 64 scalar instructions an illegal vadd.vv traps too, 9
# to 41 cycles after the first trap on this testbench. A TCM load and store, and once the port has
# left quarantine an AXI load and store, must then complete without a trap and with the data the model
# gives. The target answers 8, 20 and 30 cycles after each address. The handler is five instructions
# long, so that the second trap can follow the first closely
#include "tb.inc"

  .macro flush_round base, gap, code
  li t0, 64
  vsetvli x0, t0, e64, m8, ta, ma
  li s0, \base
  vle64.v v8, (s0)
  .rept \gap
  nop
  .endr
  vadd.vv v1, v2, v3
  addi s8, s8, 2
  tb_expect_reg s11, s8, \code

  # TCM accesses behind the two flushes
  vle64.v v16, (s1)
  vadd.vi v24, v16, \gap & 15
  vse64.v v24, (s2)
  vmv.x.s a0, v24
  tb_expect_reg s11, s8, (\code + 1)
  tb_wait_quarantine 1000, (\code + 2)

  # AXI accesses once the quarantine has ended
  li s3, \base + 0x1000
  vle64.v v16, (s3)
  vse64.v v16, (s3)
  vse64.v v24, (s4)
  tb_expect_reg s11, s8, (\code + 3)
  .endm

  tb_start
  li s8, 0
  li s11, 0
  la s1, tcm_words
  la s2, tcm_out
  li s4, 0x90340000

  # read latency 8
  flush_round 0x900c0000, 0, 1000
  flush_round 0x900c0000, 2, 1020
  flush_round 0x900c0000, 4, 1040
  flush_round 0x900c0000, 6, 1060
  flush_round 0x900c0000, 8, 1080
  flush_round 0x900c0000, 10, 1100
  flush_round 0x900c0000, 12, 1120
  flush_round 0x900c0000, 14, 1140
  flush_round 0x900c0000, 16, 1160
  flush_round 0x900c0000, 18, 1180
  flush_round 0x900c0000, 20, 1200
  flush_round 0x900c0000, 22, 1220
  flush_round 0x900c0000, 24, 1240
  flush_round 0x900c0000, 26, 1260
  flush_round 0x900c0000, 28, 1280
  flush_round 0x900c0000, 30, 1300
  flush_round 0x900c0000, 32, 1320
  flush_round 0x900c0000, 34, 1340
  flush_round 0x900c0000, 36, 1360
  flush_round 0x900c0000, 38, 1380
  flush_round 0x900c0000, 40, 1400
  flush_round 0x900c0000, 42, 1420
  flush_round 0x900c0000, 44, 1440
  flush_round 0x900c0000, 46, 1460
  flush_round 0x900c0000, 48, 1480
  flush_round 0x900c0000, 50, 1500
  flush_round 0x900c0000, 52, 1520
  flush_round 0x900c0000, 54, 1540
  flush_round 0x900c0000, 56, 1560
  flush_round 0x900c0000, 58, 1580
  flush_round 0x900c0000, 60, 1600
  flush_round 0x900c0000, 62, 1620
  flush_round 0x900c0000, 64, 1640

  # read latency 20
  flush_round 0x901c0000, 0, 2000
  flush_round 0x901c0000, 2, 2020
  flush_round 0x901c0000, 4, 2040
  flush_round 0x901c0000, 6, 2060
  flush_round 0x901c0000, 8, 2080
  flush_round 0x901c0000, 10, 2100
  flush_round 0x901c0000, 12, 2120
  flush_round 0x901c0000, 14, 2140
  flush_round 0x901c0000, 16, 2160
  flush_round 0x901c0000, 18, 2180
  flush_round 0x901c0000, 20, 2200
  flush_round 0x901c0000, 22, 2220
  flush_round 0x901c0000, 24, 2240
  flush_round 0x901c0000, 26, 2260
  flush_round 0x901c0000, 28, 2280
  flush_round 0x901c0000, 30, 2300
  flush_round 0x901c0000, 32, 2320
  flush_round 0x901c0000, 34, 2340
  flush_round 0x901c0000, 36, 2360
  flush_round 0x901c0000, 38, 2380
  flush_round 0x901c0000, 40, 2400
  flush_round 0x901c0000, 42, 2420
  flush_round 0x901c0000, 44, 2440
  flush_round 0x901c0000, 46, 2460
  flush_round 0x901c0000, 48, 2480
  flush_round 0x901c0000, 50, 2500
  flush_round 0x901c0000, 52, 2520
  flush_round 0x901c0000, 54, 2540
  flush_round 0x901c0000, 56, 2560
  flush_round 0x901c0000, 58, 2580
  flush_round 0x901c0000, 60, 2600
  flush_round 0x901c0000, 62, 2620
  flush_round 0x901c0000, 64, 2640

  # read latency 30
  flush_round 0x902c0000, 0, 3000
  flush_round 0x902c0000, 2, 3020
  flush_round 0x902c0000, 4, 3040
  flush_round 0x902c0000, 6, 3060
  flush_round 0x902c0000, 8, 3080
  flush_round 0x902c0000, 10, 3100
  flush_round 0x902c0000, 12, 3120
  flush_round 0x902c0000, 14, 3140
  flush_round 0x902c0000, 16, 3160
  flush_round 0x902c0000, 18, 3180
  flush_round 0x902c0000, 20, 3200
  flush_round 0x902c0000, 22, 3220
  flush_round 0x902c0000, 24, 3240
  flush_round 0x902c0000, 26, 3260
  flush_round 0x902c0000, 28, 3280
  flush_round 0x902c0000, 30, 3300
  flush_round 0x902c0000, 32, 3320
  flush_round 0x902c0000, 34, 3340
  flush_round 0x902c0000, 36, 3360
  flush_round 0x902c0000, 38, 3380
  flush_round 0x902c0000, 40, 3400
  flush_round 0x902c0000, 42, 3420
  flush_round 0x902c0000, 44, 3440
  flush_round 0x902c0000, 46, 3460
  flush_round 0x902c0000, 48, 3480
  flush_round 0x902c0000, 50, 3500
  flush_round 0x902c0000, 52, 3520
  flush_round 0x902c0000, 54, 3540
  flush_round 0x902c0000, 56, 3560
  flush_round 0x902c0000, 58, 3580
  flush_round 0x902c0000, 60, 3600
  flush_round 0x902c0000, 62, 3620
  flush_round 0x902c0000, 64, 3640
  fence
  tb_finish

trap_handler:
  csrr s7, mepc
  addi s7, s7, 4
  csrw mepc, s7
  addi s11, s11, 1
  mret

  .section .tohost, "aw"
  .align 6
  .globl tohost
tohost: .dword 0
  .align 6
  .globl fromhost
fromhost: .dword 0
  .section .tcm, "aw"
  .align 6
tcm_words:
  .set n, 1
  .rept 64
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 7)
  .set n, n + 1
  .endr
tcm_out:
  .space 512
  .section .tbcfg
  .ascii "eager\n"
  .ascii "core fault_dump 0\n"
  .ascii "stalls 1 1\n"
  .ascii "max_cycles 2000000\n"
  .ascii "latency 8 8\n"
  .ascii "latency_range 0x901c0000 0x2000 20 20\n"
  .ascii "latency_range 0x902c0000 0x2000 30 30\n"
  .ascii "region 0x900c0000 0x10 slverr\n"
  .ascii "region 0x901c0000 0x10 slverr\n"
  .ascii "region 0x902c0000 0x10 slverr\n"
