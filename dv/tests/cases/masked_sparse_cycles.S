# classes: int,mem,stride,seg,idx,mask
# harness: --verbose
# spike: no
# cycles of masked accesses whose only active element is the last of a full group, so every chunk
# before it holds no active element, for each access form; make test-sparse prints them
# each figure is the counter span from CYCLE_LO cleared to CYCLE_LO read around one access, less
# the same span around no instruction, so it counts from the access's issue to its retire
# every access must finish within ceil(8n/7) + 20 cycles, n counting the elements moved (the fields
# of the active segment), the figure the design gives an indexed access of n active elements
# the counters are APB registers, which Spike does not model, so the program does not run there
# the core offers, commits and takes results at once, so a span holds no commit delay or wrong
# path of the core and counts the design's own cycles
#include "tb.inc"

  .equ CYCLE_LO, 0x0c0
  .equ CYCLE_HI, 0x0c4
  .equ MARKER, 0x5350000000000000

  .macro span sew, lmul, vl, op:vararg
  li t2, \vl
  vsetvli t0, t2, e\sew, \lmul, tu, mu
  mv t3, t0
  sw x0, CYCLE_LO(s2)
  .ifnb \op
  \op
  .endif
  vsetvli t0, t2, e\sew, \lmul, tu, mu
  mv t3, t0
  lwu s3, CYCLE_LO(s2)
  lwu t1, CYCLE_HI(s2)
  slli t1, t1, 32
  or s3, s3, t1
  .endm

  # s3 less the baseline in s4, reported as marker \id and compared with the figure for n
  # elements moved; the comparison sets s5 without a branch, which would let the core issue the
  # next access on a wrong path inside the following span
  .macro timed id, n, sew, lmul, vl, op:vararg
  span \sew, \lmul, \vl, \op
  sub s3, s3, s4
  li t4, MARKER | (\id << 32)
  or t4, t4, s3
  li t5, TB_CTRL + 0x18
  sd t4, 0(t5)
  li t4, (8 * \n + 6) / 7 + 20
  sltu t4, t4, s3
  or s5, s5, t4
  .endm

  .macro mask table
  la t0, \table
  vsetivli x0, 8, e64, m1, tu, mu
  vle64.v v0, (t0)
  .endm

  tb_start
  li s2, TB_APB
  li s5, 0
  li s0, TCM
  li s1, TCM + 0x8000
  li s6, 8
  li s7, 12
  li s8, 512
  vsetvli x0, s8, e8, m8, tu, mu
  vle8.v v16, (s0)
  vid.v v8

  # baseline span
  span 8, m8, 512
  mv s4, s3
  li t4, MARKER
  or t4, t4, s4
  li t5, TB_CTRL + 0x18
  sd t4, 0(t5)

  # 512 elements of 8 bits, element 511 active
  mask last_512
  timed 1, 1, 8, m8, 512, vlse8.v v24, (s0), s6, v0.t
  timed 2, 1, 8, m8, 512, vsse8.v v16, (s1), s6, v0.t
  timed 3, 1, 8, m8, 512, vle8.v v24, (s0), v0.t
  timed 4, 1, 8, m8, 512, vse8.v v16, (s1), v0.t
  timed 5, 1, 8, m8, 512, vluxei8.v v24, (s0), v8, v0.t
  timed 6, 1, 8, m8, 512, vsuxei8.v v16, (s1), v8, v0.t

  # 64 elements of 64 bits, element 63 active
  mask last_64
  timed 7, 1, 64, m8, 64, vlse64.v v24, (s0), s6, v0.t
  timed 8, 1, 64, m8, 64, vsse64.v v16, (s1), s6, v0.t

  # 128 segments, segment 127 active
  mask last_128
  timed 9, 2, 16, m4, 128, vlsseg2e16.v v24, (s0), s7, v0.t
  timed 10, 2, 16, m4, 128, vssseg2e16.v v16, (s1), s7, v0.t
  timed 11, 4, 8, m2, 128, vlseg4e8.v v24, (s0), v0.t
  timed 12, 4, 8, m2, 128, vsseg4e8.v v16, (s1), v0.t

  # elements 0 and 511 active: the access goes from the first chunk straight to the last
  mask first_last_512
  timed 13, 2, 8, m8, 512, vlse8.v v24, (s0), s6, v0.t

  # the first and last element of one chunk active: the access passes over the empty groups of
  # four between them
  mask first_last_32
  timed 14, 2, 8, m8, 512, vlse8.v v24, (s0), s6, v0.t
  timed 15, 2, 8, m8, 512, vsse8.v v16, (s1), s6, v0.t
  mask first_last_16
  timed 16, 2, 16, m8, 256, vlse16.v v24, (s0), s7, v0.t

  bnez s5, fail
  tb_pass
fail:
  tb_fail 1
  tb_handler

  .section .data
resume_table: .dword 0
  .align 6
last_512:
  .dword 0, 0, 0, 0, 0, 0, 0, 0x8000000000000000
last_64:
  .dword 0x8000000000000000, 0, 0, 0, 0, 0, 0, 0
last_128:
  .dword 0, 0x8000000000000000, 0, 0, 0, 0, 0, 0
first_last_512:
  .dword 1, 0, 0, 0, 0, 0, 0, 0x8000000000000000
first_last_32:
  .dword 0x80000001, 0, 0, 0, 0, 0, 0, 0
first_last_16:
  .dword 0x8001, 0, 0, 0, 0, 0, 0, 0

  .section .tcm, "aw"
  .set n, 1
  .rept 512
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 7)
  .set n, n + 1
  .endr

  .section .tbcfg
  .ascii "eager\n"
