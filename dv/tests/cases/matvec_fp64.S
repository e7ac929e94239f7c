# classes: int,mem,fp
# spike: no
# harness: --verbose
# y = A x for a 64x64 FP64 matrix held column by column in the TCM, at LMUL 8, with three load
# buffers and each vfmacc.vf issued ahead of the load two columns on
# the core model holds every scalar load until the vector unit is idle, so the elements of x are
# small integers formed in registers, which keeps scalar loads out of the timed loop
#include "tb.inc"

  .equ CTRL, 0x004
  .equ CYCLE_LO, 0x0c0
  .equ CYCLE_HI, 0x0c4
  .equ FMA_BUSY_LO, 0x0c8
  .equ FMA_BUSY_HI, 0x0cc
  .equ PERF_EN, 2
  .equ MARKER_CYCLES, 0x4d56000000000000
  .equ MARKER_BUSY, 0x4d57000000000000

  .macro column
  li t1, ((col * 7) % 17) - 8
  fcvt.d.l fa0, t1
  .if (col % 3) == 0
  vfmacc.vf v8, fa0, v16
  .elseif (col % 3) == 1
  vfmacc.vf v8, fa0, v24
  .else
  vfmacc.vf v8, fa0, v0
  .endif
  .if col < 62
  .if (col % 3) == 0
  vle64.v v0, (s0)
  .elseif (col % 3) == 1
  vle64.v v16, (s0)
  .else
  vle64.v v24, (s0)
  .endif
  addi s0, s0, 512
  .endif
  .set col, col + 1
  .endm

  tb_start
  la s0, matrix
  li s2, TB_APB
  vsetvli t0, x0, e64, m8, ta, ma
  vmv.v.i v8, 0
  li t0, PERF_EN
  sw t0, CTRL(s2)

  # the write to CYCLE_LO clears the counters just before the first load, and the vsetvli result
  # arrives only after the last vfmacc has retired, so the window runs from first load to last commit
  sw x0, CYCLE_LO(s2)
  vle64.v v16, (s0)
  addi s0, s0, 512
  vle64.v v24, (s0)
  addi s0, s0, 512
  .set col, 0
  .rept 64
  column
  .endr
  vsetvli t0, x0, e64, m8, ta, ma
  lwu s3, CYCLE_LO(s2)
  lwu t1, CYCLE_HI(s2)
  lwu s4, FMA_BUSY_LO(s2)
  lwu t2, FMA_BUSY_HI(s2)
  slli t1, t1, 32
  or s3, s3, t1
  slli t2, t2, 32
  or s4, s4, t2

  # counters to the harness, y to the TCM, and a failure below 85%
  li t3, TB_CTRL + 0x18
  li t4, MARKER_CYCLES
  or t4, t4, s3
  sd t4, 0(t3)
  li t4, MARKER_BUSY
  or t4, t4, s4
  sd t4, 0(t3)
  la t0, y
  vse64.v v8, (t0)
  beqz s3, fail
  li t0, 100
  mul t1, s4, t0
  li t0, 85
  mul t2, s3, t0
  bltu t1, t2, fail
  tb_pass
fail:
  li t0, 3
  la t1, tohost
  sd t0, 0(t1)
1:
  j 1b
  tb_handler

  .section .data
resume_table: .dword 0
  .align 3

  .section .tcm, "aw"
  .align 6
matrix:
  .set rnd, 0x2545f491
  .rept 4096
  .set rnd, (rnd ^ (rnd << 13)) & 0xffffffff
  .set rnd, rnd ^ (rnd >> 17)
  .set rnd, (rnd ^ (rnd << 5)) & 0xffffffff
  .dword 0x3fe0000000000000 | (rnd << 20) | ((rnd & 1) << 63)
  .endr
y:
  .space 512
