# classes: int,mem,pmp,ecc,seg,stride,idx,mask
# segment loads and stores of two to eight fields, sparse masks, that fault at a middle field of a
# segment: at a locked PMP region without permissions (machine mode), whose lower end is placed at
# that field's first byte, and at a double-bit error in the word of that field, which the handler
# clears before it resumes the access from vstart. The fields before the faulting one in its segment
# are written, the others and every later segment are not. Also two faults in one segment (the lower
# field wins), a double-bit error under a segment store that covers its word whole (no fault), fully
# masked segment accesses, resumes from a vstart set by the program, and segment loads back to back
# with arithmetic and slides writing other registers meanwhile
#include "tb.inc"

  .equ DENY, TCM + 0x7000
  .equ BASE, TCM + 0x6800
  .equ SPARSE, 0x9249249249249249

# v8 to v15 set to all ones, so fields that are not written stay visible
.macro fill
  vsetvli t1, x0, e64, m8, ta, mu
  vmv.v.i v8, -1
.endm

# v0 = every third element and element \k
.macro mask k
  li t0, SPARSE | (1 << \k)
  vsetivli x0, 1, e64, m1, tu, mu
  vmv.s.x v0, t0
.endm

.macro inject addr
  li t0, \addr
  li t1, TB_CTRL
  sd t0, 0(t1)
.endm

.macro clear_errors
  li t1, TB_CTRL + 0x10
  sd x0, 0(t1)
.endm

# unit-stride segment access with field \f of segment \k on the first denied byte
.macro pmp_unit op, nf, w, lmul, vl, k, f, cause, count, code
  fill
  mask \k
  li a2, \vl
  vsetvli x0, a2, e\w, \lmul, tu, mu
  li s9, DENY - (\k * \nf + \f) * (\w / 8)
  \op\nf\()e\w\().v v8, (s9), v0.t
  tb_expect_fault \count, \cause, \k, \code
.endm

  tb_start
  # region 1: locked, top of range, no access, from DENY to DENY + 0x400
  li t0, DENY >> 2
  csrw pmpaddr0, t0
  li t0, (DENY + 0x400) >> 2
  csrw pmpaddr1, t0
  li t0, 0x8800
  csrw pmpcfg0, t0

  # unit-stride loads and stores, PMP at a middle field
  pmp_unit vlseg, 2, 8, m1, 40, 37, 1, 5, 1, 10
  pmp_unit vlseg, 3, 16, m1, 20, 9, 1, 5, 2, 11
  pmp_unit vlseg, 4, 32, m1, 8, 5, 2, 5, 3, 12
  pmp_unit vlseg, 5, 8, m1, 30, 21, 2, 5, 4, 13
  pmp_unit vlseg, 6, 16, m1, 10, 6, 3, 5, 5, 14
  pmp_unit vlseg, 7, 8, m1, 20, 13, 3, 5, 6, 15
  pmp_unit vlseg, 8, 64, m1, 8, 6, 4, 5, 7, 16
  pmp_unit vlseg, 8, 32, m1, 8, 2, 7, 5, 8, 17
  pmp_unit vlseg, 2, 64, m2, 8, 3, 1, 5, 9, 18
  pmp_unit vlseg, 4, 16, m2, 24, 19, 2, 5, 10, 19
  pmp_unit vsseg, 2, 8, m1, 40, 37, 1, 7, 11, 20
  pmp_unit vsseg, 3, 16, m1, 20, 9, 1, 7, 12, 21
  pmp_unit vsseg, 5, 8, m1, 30, 21, 2, 7, 13, 22
  pmp_unit vsseg, 7, 8, m1, 20, 13, 3, 7, 14, 23
  pmp_unit vsseg, 8, 64, m1, 8, 6, 4, 7, 15, 24
  pmp_unit vsseg, 6, 32, m1, 8, 3, 5, 7, 16, 25

  # strided: segment 7 field 2 on the first denied byte
  fill
  mask 7
  li s11, 40
  vsetivli x0, 12, e16, m1, tu, mu
  li s9, DENY - 7 * 40 - 4
  vlsseg4e16.v v8, (s9), s11, v0.t
  tb_expect_fault 17, 5, 7, 30
  vssseg4e16.v v8, (s9), s11, v0.t
  tb_expect_fault 18, 7, 7, 31

  # indexed: segment 5 field 1 on the first denied byte, every other segment below the region
  vsetivli x0, 8, e32, m1, ta, mu
  vid.v v28
  vsll.vi v24, v28, 6
  vmseq.vi v0, v28, 5
  li t0, 0x400 - 4
  vmerge.vxm v24, v24, t0, v0
  fill
  mask 5
  vsetivli x0, 8, e32, m1, tu, mu
  li s9, DENY - 0x400
  vluxseg3ei32.v v8, (s9), v24, v0.t
  tb_expect_fault 19, 5, 5, 32
  fill
  vsetivli x0, 8, e32, m1, tu, mu
  vloxseg3ei32.v v8, (s9), v24, v0.t
  tb_expect_fault 20, 5, 5, 33
  vsoxseg3ei32.v v8, (s9), v24, v0.t
  tb_expect_fault 21, 7, 5, 34

  # two faults in segment 3: a double-bit error on the word of fields 1 and 2, PMP from field 5
  fill
  mask 3
  li s9, DENY - 3 * 32 - 20
  inject DENY - 16
  vsetivli x0, 8, e32, m1, tu, mu
  vlseg8e32.v v8, (s9), v0.t
  tb_expect_fault 22, 5, 3, 40
  clear_errors

  # a double-bit error on a middle field's word, resumed from vstart after the handler clears it
  fill
  mask 5
  li s9, BASE
  inject BASE + 5 * 16 + 8
  vsetivli x0, 8, e32, m1, tu, mu
dbe_a:
  vlseg4e32.v v8, (s9), v0.t
  tb_expect_fault 23, 5, 5, 50
  fill
  mask 6
  inject BASE + 6 * 64 + 40
  vsetivli x0, 8, e64, m1, tu, mu
dbe_b:
  vlseg8e64.v v8, (s9), v0.t
  tb_expect_fault 24, 5, 6, 51
  fill
  mask 7
  inject BASE + 72
  li a2, 12
  vsetvli x0, a2, e16, m1, tu, mu
dbe_c:
  vlseg5e16.v v8, (s9), v0.t
  tb_expect_fault 25, 5, 7, 52
  vsetivli x0, 4, e64, m1, ta, mu
  vid.v v24
  li t0, 72
  vmul.vx v24, v24, t0
  fill
  mask 2
  inject BASE + 2 * 72 + 8
  vsetivli x0, 4, e64, m1, tu, mu
dbe_d:
  vluxseg3ei64.v v8, (s9), v24, v0.t
  tb_expect_fault 26, 5, 2, 53
  li s10, TCM + 0x5000
  li t0, (1 << 2) | (1 << 5) | (1 << 9)
  vsetivli x0, 1, e64, m1, tu, mu
  vmv.s.x v0, t0
  inject TCM + 0x5000 + 32
  vsetivli x0, 16, e16, m1, tu, mu
dbe_e:
  vsseg3e16.v v8, (s10), v0.t
  tb_expect_fault 27, 7, 5, 54
  li s11, 9
  inject TCM + 0x5100 + 64
  vsetivli x0, 12, e8, m1, tu, mu
  li s10, TCM + 0x5100
dbe_f:
  vssseg2e8.v v8, (s10), s11
  tb_expect_fault 28, 7, 7, 55

  # a double-bit error under a segment store that covers its word whole: no fault
  li s10, TCM + 0x5200
  inject TCM + 0x5200 + 16 * 3 + 8
  vsetivli x0, 8, e32, m1, tu, mu
  vsseg4e32.v v8, (s10)
  vlseg4e32.v v16, (s10)
  tb_expect_fault 28, 7, 7, 56

  # fully masked segment accesses
  vsetivli x0, 8, e8, m1, ta, mu
  vmclr.m v0
  li s9, BASE
  vlseg2e8.v v8, (s9), v0.t
  vsetivli x0, 8, e16, m1, tu, mu
  vlseg3e16.v v8, (s9), v0.t
  vsseg4e16.v v8, (s10), v0.t
  vsetivli x0, 8, e32, m1, tu, mu
  vlseg5e32.v v8, (s9), v0.t
  vsetivli x0, 8, e64, m1, tu, mu
  vlseg8e64.v v8, (s9), v0.t
  vsetivli x0, 8, e8, m1, tu, mu
  vsseg7e8.v v8, (s10), v0.t
  li s11, 24
  vlsseg6e8.v v8, (s9), s11, v0.t

  # resumes from a vstart the program sets
  fill
  mask 9
  li a2, 20
  vsetvli x0, a2, e16, m1, tu, mu
  li t0, 9
  csrw vstart, t0
  vlseg3e16.v v8, (s9), v0.t
  vsetivli x0, 8, e64, m1, tu, mu
  li t0, 6
  csrw vstart, t0
  vlseg8e64.v v8, (s9)
  li t0, 3
  csrw vstart, t0
  vsseg5e64.v v8, (s10)
  li a2, 30
  vsetvli x0, a2, e8, m1, tu, mu
  li t0, 29
  csrw vstart, t0
  vsseg7e8.v v8, (s10), v0.t
  li t0, 30
  csrw vstart, t0
  vlseg7e8.v v8, (s9)

  # segment loads back to back with other register writes between them
  vsetvli t1, x0, e64, m8, ta, mu
  vid.v v16
  vid.v v24
  mask 13
  vsetivli x0, 16, e16, m1, tu, mu
  vlseg8e16.v v8, (s9), v0.t
  vadd.vv v16, v16, v24
  vslideup.vi v25, v24, 3
  vsetivli x0, 8, e64, m1, tu, mu
  vlseg7e64.v v1, (s9)
  vmul.vv v17, v16, v24
  vsetivli x0, 16, e8, m1, tu, mu
  vlseg5e8.v v8, (s9), v0.t
  vslidedown.vi v26, v24, 1
  vadd.vi v18, v17, 3
  vsetivli x0, 8, e32, m1, tu, mu
  vlseg6e32.v v8, (s9), v0.t
  vlseg3e32.v v2, (s9)
  vadd.vv v19, v18, v17
  vsetivli x0, 8, e64, m2, tu, mu
  vlseg4e64.v v8, (s9), v0.t
  vsetivli x0, 8, e64, m1, tu, mu
  vor.vv v20, v19, v16

  tb_pass
  tb_handler
  .section .data
resume_table: .dword dbe_a, dbe_b, dbe_c, dbe_d, dbe_e, dbe_f, 0
  .section .tcm, "aw"
  .space 0x5000
  .set n, 1
  .rept 1024
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 7)
  .set n, n + 1
  .endr
  .rept 512
  .dword (n * 0x0123456789abcdef) ^ (n << 3)
  .set n, n + 1
  .endr
