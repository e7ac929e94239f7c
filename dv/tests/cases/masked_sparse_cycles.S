# classes: int,mem,stride,seg,idx,mask
# harness: --verbose
# spike: no
# cycles of masked accesses whose only active element is the last of a full group, so every chunk
# before it holds no active element, for each access form; make test-sparse prints them
# accesses whose v0 is written by the instruction just before them run in pairs, first chunk empty
# and then first chunk active with as many active elements and chunks, and the first of a pair must
# take no more cycles than the second; segment walks run with the first and last segment of a chunk
# active, and unmasked accesses from a vstart past the first chunk against one inside it
# each figure is the counter span from CYCLE_LO cleared to CYCLE_LO read around one access, less
# the same span around no instruction, so it counts from the access's issue to its retire
# every access timed alone must finish within ceil(8n/7) + 20 cycles, n counting the elements moved
# (the fields of the active segments), the figure the design gives an indexed access of n active
# elements; a pair's spans hold its v0 writer as well and have no such bound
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

  # s3 less the baseline, reported as marker \id
  .macro report id
  sub s3, s3, s4
  li t4, MARKER | (\id << 32)
  or t4, t4, s3
  li t5, TB_CTRL + 0x18
  sd t4, 0(t5)
  .endm

  # s5 is set when the span in s3 is shorter than the one kept in s10
  .macro no_worse
  sltu t4, s3, s10
  or s5, s5, t4
  .endm

  # v0 written just before the access
  .macro seq_late op:vararg
  vmseq.vx v0, v8, s9
  \op
  .endm

  .macro seq_zero op:vararg
  vmseq.vx v0, v8, x0
  \op
  .endm

  .macro vmsne_late op:vararg
  vmsne.vv v0, v8, v8
  \op
  .endm

  .macro vlm_late table, op:vararg
  la t4, \table
  vlm.v v0, (t4)
  \op
  .endm

  .macro from_vstart first, op:vararg
  li t4, \first
  csrw vstart, t4
  \op
  .endm

  # the access with v0 from vmseq, first chunk empty, then first chunk active: at SEW 8 LMUL 8,
  # where v8 holds the element index modulo 256, elements 40 and 296 against 0 and 256
  .macro pair late, full, sew, lmul, vl, op:vararg
  span \sew, \lmul, \vl, seq_late \op
  report \late
  mv s10, s3
  span \sew, \lmul, \vl, seq_zero \op
  report \full
  no_worse
  .endm

  .macro vlm_pair late, full, op:vararg
  span 8, m8, 512, vlm_late mask_40_296, \op
  report \late
  mv s10, s3
  span 8, m8, 512, vlm_late mask_0_256, \op
  report \full
  no_worse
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

  # v0 written by the instruction just before the access, with the first chunk empty (elements
  # 40 and 296 active), and the same access with elements 0 and 256 active; the first of each
  # pair must take no more cycles than the second
  li s9, 40
  pair 17, 18, 8, m8, 512, vlse8.v v24, (s0), s6, v0.t
  pair 19, 20, 8, m8, 512, vsse8.v v16, (s1), s6, v0.t
  pair 21, 22, 8, m8, 512, vle8.v v24, (s0), v0.t
  pair 23, 24, 8, m8, 512, vluxei8.v v24, (s0), v8, v0.t
  # v0 from vlm, the same pairs of elements
  vlm_pair 27, 28, vlse8.v v24, (s0), s6, v0.t
  vlm_pair 29, 30, vsse8.v v16, (s1), s6, v0.t
  # v0 from vmsne with no element active, against vmseq with element 0 active
  span 8, m8, 512, vmsne_late vlse8.v v24, (s0), s6, v0.t
  report 31
  mv s10, s3
  span 8, m8, 512, seq_zero vlse8.v v24, (s0), s6, v0.t
  report 32
  no_worse

  # segment walks over inactive segments: the first and last segment of a chunk active
  mask first_last_16
  timed 33, 4, 16, m4, 128, vlsseg2e16.v v24, (s0), s7, v0.t
  timed 34, 4, 16, m4, 128, vssseg2e16.v v16, (s1), s7, v0.t
  mask first_last_32
  timed 35, 8, 8, m2, 128, vlseg4e8.v v24, (s0), v0.t
  timed 36, 8, 8, m2, 128, vsseg4e8.v v16, (s1), v0.t
  timed 37, 8, 8, m2, 128, vlsseg4e8.v v24, (s0), s7, v0.t

  # unmasked from vstart 40, first chunk empty, against vstart 8 over as many elements
  timed 38, 24, 8, m8, 64, from_vstart 40, vlse8.v v24, (s0), s6
  mv s10, s3
  timed 39, 24, 8, m8, 32, from_vstart 8, vlse8.v v24, (s0), s6
  no_worse
  timed 40, 24, 8, m8, 64, from_vstart 40, vse8.v v16, (s1)
  mv s10, s3
  timed 41, 24, 8, m8, 32, from_vstart 8, vse8.v v16, (s1)
  no_worse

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
mask_40_296:
  .dword 0x10000000000, 0, 0, 0, 0x10000000000, 0, 0, 0
mask_0_256:
  .dword 1, 0, 0, 0, 1, 0, 0, 0

  .section .tbcfg
  .ascii "eager\n"
