# classes: mem
# harness: --verbose
# spike: no
# cycles of back-to-back unit-stride TCM stores of 16 EGs each, and of a copy loop that loads
# 16 EGs and stores them, eight of each; make test-stream prints the cycles per EG
# each figure is the counter span from CYCLE_LO cleared to CYCLE_LO read around the accesses,
# less the same span around no instruction
# the counters are APB registers, which Spike does not model, so the program does not run there
#include "tb.inc"

  .equ CYCLE_LO, 0x0c0
  .equ CYCLE_HI, 0x0c4
  .equ MARKER, 0x5354000000000000
  .equ BLOCK, 512

  .macro span body:vararg
  vsetvli t0, s8, e64, m8, tu, mu
  mv t3, t0
  sw x0, CYCLE_LO(s2)
  .ifnb \body
  \body
  .endif
  vsetvli t0, s8, e64, m8, tu, mu
  mv t3, t0
  lwu s3, CYCLE_LO(s2)
  lwu t1, CYCLE_HI(s2)
  slli t1, t1, 32
  or s3, s3, t1
  .endm

  .macro report id
  sub s3, s3, s4
  li t4, MARKER | (\id << 32)
  or t4, t4, s3
  li t5, TB_CTRL + 0x18
  sd t4, 0(t5)
  .endm

  .macro stores
  .set offset, 0
  .rept 8
  li t2, TCM + 0x8000 + offset
  vse64.v v8, (t2)
  .set offset, offset + BLOCK
  .endr
  .endm

  .macro copies
  .set offset, 0
  .rept 8
  li t2, TCM + offset
  vle64.v v16, (t2)
  li t2, TCM + 0x8000 + offset
  vse64.v v16, (t2)
  .set offset, offset + BLOCK
  .endr
  .endm

  tb_start
  li s2, TB_APB
  li s0, TCM
  li s1, TCM + 0x8000
  li s8, 64
  vsetvli x0, s8, e64, m8, tu, mu
  vle64.v v8, (s0)

  # baseline span
  span
  mv s4, s3
  li t4, MARKER
  or t4, t4, s4
  li t5, TB_CTRL + 0x18
  sd t4, 0(t5)

  # eight stores of 16 EGs, then eight loads and stores of 16 EGs
  span stores
  report 1
  span copies
  report 2

  # the copies landed
  vsetvli x0, s8, e64, m8, tu, mu
  li t2, TCM + 0x8000 + 7 * BLOCK
  vle64.v v24, (t2)
  li t2, TCM + 7 * BLOCK
  vle64.v v16, (t2)
  vmsne.vv v0, v24, v16
  vcpop.m t4, v0
  bnez t4, fail
  tb_pass
fail:
  tb_fail 1
  tb_handler

  .section .data
resume_table: .dword 0

  .section .tcm, "aw"
  .set n, 1
  .rept 512
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 7)
  .set n, n + 1
  .endr
