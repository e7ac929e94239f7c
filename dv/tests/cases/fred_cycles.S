# classes: int,mem,fp,perm
# harness: --verbose
# spike: no
# cycles of the FP reductions over a full LMUL 8 group, SEW 64 with vl = 64 and SEW 32 with
# vl = 128; make test-fred prints them
# each figure is the counter span from CYCLE_LO cleared to CYCLE_LO read around one reduction,
# less the same span around no instruction, so it counts from the reduction's issue to its retire
# the sums must finish within 5 cycles per element (the adder latency) plus 20
# the counters are APB registers, which Spike does not model, so the program does not run there
#include "tb.inc"

  .equ CYCLE_LO, 0x0c0
  .equ CYCLE_HI, 0x0c4
  .equ MARKER, 0x4652000000000000
  .equ ALLOWANCE, 20
  .equ ADDER_LATENCY, 5

  .macro span sew, vl, op
  li t2, \vl
  vsetvli t0, t2, e\sew, m8, ta, ma
  mv t3, t0
  sw x0, CYCLE_LO(s2)
  .ifnb \op
  \op v16, v8, v1
  .endif
  vsetvli t0, t2, e\sew, m8, ta, ma
  mv t3, t0
  lwu s3, CYCLE_LO(s2)
  lwu t1, CYCLE_HI(s2)
  slli t1, t1, 32
  or s3, s3, t1
  .endm

  # s3 less the baseline in s4, reported as marker \id and checked against \limit when it is nonzero
  .macro timed id, sew, vl, op, limit
  span \sew, \vl, \op
  sub s3, s3, s4
  li t4, MARKER | (\id << 32)
  or t4, t4, s3
  li t5, TB_CTRL + 0x18
  sd t4, 0(t5)
  .if \limit
  li t4, \limit
  bleu s3, t4, .Lmet\@
  li t4, 1
  sd t4, 0(s5)
.Lmet\@:
  .endif
  .endm

  .macro baseline sew, vl, id
  span \sew, \vl
  mv s4, s3
  li t4, MARKER | (\id << 32)
  or t4, t4, s4
  li t5, TB_CTRL + 0x18
  sd t4, 0(t5)
  .endm

  tb_start
  li s2, TB_APB
  la s5, missed
  la t0, operands
  vsetvli t1, x0, e64, m8, ta, ma
  vle64.v v8, (t0)
  vsetivli x0, 1, e64, m1, ta, ma
  la t0, scalar
  vle64.v v1, (t0)

  # SEW 64, vl = 64
  baseline 64, 64, 0
  timed 1, 64, 64, vfredusum.vs, 64 * ADDER_LATENCY + ALLOWANCE
  timed 2, 64, 64, vfredosum.vs, 64 * ADDER_LATENCY + ALLOWANCE
  timed 3, 64, 64, vfredmin.vs, 0
  timed 4, 64, 64, vfredmax.vs, 0

  # SEW 32, vl = 128
  baseline 32, 128, 11
  timed 5, 32, 128, vfredusum.vs, 128 * ADDER_LATENCY + ALLOWANCE
  timed 6, 32, 128, vfredosum.vs, 128 * ADDER_LATENCY + ALLOWANCE
  timed 7, 32, 128, vfredmin.vs, 0
  timed 8, 32, 128, vfredmax.vs, 0
  timed 9, 32, 128, vfwredusum.vs, 128 * ADDER_LATENCY + ALLOWANCE
  timed 10, 32, 128, vfwredosum.vs, 128 * ADDER_LATENCY + ALLOWANCE

  ld t0, 0(s5)
  bnez t0, fail
  tb_pass
fail:
  tb_fail 1
  tb_handler

  .section .data
resume_table: .dword 0
missed: .dword 0
  # the core takes every transfer at once, so the spans hold the design's own cycles only
  .section .tbcfg
  .ascii "eager\n"

  .section .tcm, "aw"
  .align 6
scalar:
  .dword 0x3ff8000000000000
  .align 6
operands:
  .set rnd, 0x1b873593
  .rept 64
  .set rnd, (rnd ^ (rnd << 13)) & 0xffffffff
  .set rnd, rnd ^ (rnd >> 17)
  .set rnd, (rnd ^ (rnd << 5)) & 0xffffffff
  .word 0x3f000000 | (rnd & 0x7fffff) | ((rnd & 0x800000) << 8)
  .word 0x3fe00000 | ((rnd >> 9) & 0xfffff) | (rnd & 0x80000000)
  .endr
