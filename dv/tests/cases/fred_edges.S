# classes: int,mem,fp,perm,mask
# FP reductions over signed zeros, infinities, quiet and signaling NaNs with payloads, masked-off
# operands, vl = 0 and no active element, for the ordered and unordered sums, their widening forms,
# and minimum and maximum; each result and the fflags it raised are checked, and the fflags are
# also moved into v20, so a comparison with Spike covers them
#include "tb.inc"

  .equ RNE, 0
  .equ RTZ, 1
  .equ RDN, 2
  .equ RUP, 3
  .equ RMM, 4
  .equ ALL, -1
  .equ NV, 0x10
  .equ OFNX, 0x05
  .equ UNTOUCHED, 0x5a5a5a5a5a5a5a5a

  .equ PZ, 0x0000000000000000
  .equ NZ, 0x8000000000000000
  .equ ONE, 0x3ff0000000000000
  .equ MONE, 0xbff0000000000000
  .equ TWO, 0x4000000000000000
  .equ SEVEN, 0x401c000000000000
  .equ MAX, 0x7fefffffffffffff
  .equ PINF, 0x7ff0000000000000
  .equ NINF, 0xfff0000000000000
  .equ QNAN, 0x7ff8000000000000
  .equ QPAY, 0x7ff800000000beef
  .equ SNAN, 0x7ff0000000000001
  .equ SPAY, 0x7ff4000000000abc

  .equ PZS, 0x00000000
  .equ NZS, 0x80000000
  .equ ONES, 0x3f800000
  .equ MAXS, 0x7f7fffff
  .equ PINFS, 0x7f800000
  .equ NINFS, 0xff800000
  .equ QNANS, 0x7fc00000
  .equ QPAYS, 0x7fc0beef
  .equ SNANS, 0x7f800001
  # results read at SEW 32 are sign-extended by vmv.x.s
  .equ NZX, 0xffffffff80000000
  .equ NINFX, 0xffffffffff800000
  .equ SEVENS, 0x40e00000

  .set check, 0

  # \op at SEW \sew over eight elements, vl \vl, frm \rm, mask bits \mask (ALL for an unmasked
  # instruction) and scalar \scalar; element 0 of the result, read at SEW \rsew, must be \result
  # and the fflags \flags
  .macro fred op, sew, rsew, vl, rm, mask, scalar, result, flags, e0, e1, e2, e3, e4, e5, e6, e7
  .pushsection .tcm, "aw"
  .align 6
.Lvector\@:
  .if \sew == 64
  .dword \e0, \e1, \e2, \e3, \e4, \e5, \e6, \e7
  .else
  .word \e0, \e1, \e2, \e3, \e4, \e5, \e6, \e7
  .endif
  .popsection
  fsrmi \rm
  vsetivli x0, 1, e64, m1, ta, mu
  li t0, \mask
  vmv.s.x v0, t0
  li t0, \scalar
  vmv.s.x v1, t0
  li t0, UNTOUCHED
  vmv.s.x v16, t0
  la t1, .Lvector\@
  vsetivli x0, 8, e\sew, m1, ta, mu
  vle\sew\().v v8, (t1)
  vsetivli x0, \vl, e\sew, m1, ta, mu
  fsflags x0
  .if \mask == ALL
  \op v16, v8, v1
  .else
  \op v16, v8, v1, v0.t
  .endif
  frflags a0
  vsetivli x0, 1, e\rsew, m1, ta, mu
  vmv.x.s a1, v16
  .set check, check + 1
  tb_check a1, \result, check
  .set check, check + 1
  tb_check a0, \flags, check
  vsetivli x0, 1, e64, m1, ta, mu
  vmv.s.x v20, a0
  .endm

  # the same case for both sums
  .macro sums sew, rsew, vl, rm, mask, scalar, result, flags, e0, e1, e2, e3, e4, e5, e6, e7
  fred vfredosum.vs, \sew, \rsew, \vl, \rm, \mask, \scalar, \result, \flags, \e0, \e1, \e2, \e3, \e4, \e5, \e6, \e7
  fred vfredusum.vs, \sew, \rsew, \vl, \rm, \mask, \scalar, \result, \flags, \e0, \e1, \e2, \e3, \e4, \e5, \e6, \e7
  .endm

  .macro wsums vl, rm, mask, scalar, result, flags, e0, e1, e2, e3, e4, e5, e6, e7
  fred vfwredosum.vs, 32, 64, \vl, \rm, \mask, \scalar, \result, \flags, \e0, \e1, \e2, \e3, \e4, \e5, \e6, \e7
  fred vfwredusum.vs, 32, 64, \vl, \rm, \mask, \scalar, \result, \flags, \e0, \e1, \e2, \e3, \e4, \e5, \e6, \e7
  .endm

  tb_start

  # FP64 signed zeros under every rounding mode
  sums 64, 64, 8, RNE, ALL, NZ, NZ, 0, NZ, NZ, NZ, NZ, NZ, NZ, NZ, NZ
  sums 64, 64, 8, RTZ, ALL, NZ, NZ, 0, NZ, NZ, NZ, NZ, NZ, NZ, NZ, NZ
  sums 64, 64, 8, RDN, ALL, NZ, NZ, 0, NZ, NZ, NZ, NZ, NZ, NZ, NZ, NZ
  sums 64, 64, 8, RUP, ALL, NZ, NZ, 0, NZ, NZ, NZ, NZ, NZ, NZ, NZ, NZ
  sums 64, 64, 8, RMM, ALL, NZ, NZ, 0, NZ, NZ, NZ, NZ, NZ, NZ, NZ, NZ
  sums 64, 64, 8, RNE, ALL, PZ, PZ, 0, NZ, NZ, NZ, NZ, NZ, NZ, NZ, NZ
  sums 64, 64, 8, RTZ, ALL, PZ, PZ, 0, NZ, NZ, NZ, NZ, NZ, NZ, NZ, NZ
  sums 64, 64, 8, RDN, ALL, PZ, NZ, 0, NZ, NZ, NZ, NZ, NZ, NZ, NZ, NZ
  sums 64, 64, 8, RUP, ALL, PZ, PZ, 0, NZ, NZ, NZ, NZ, NZ, NZ, NZ, NZ
  sums 64, 64, 8, RMM, ALL, PZ, PZ, 0, NZ, NZ, NZ, NZ, NZ, NZ, NZ, NZ
  sums 64, 64, 8, RNE, ALL, NZ, PZ, 0, NZ, PZ, NZ, NZ, NZ, NZ, NZ, NZ
  sums 64, 64, 8, RTZ, ALL, NZ, PZ, 0, NZ, PZ, NZ, NZ, NZ, NZ, NZ, NZ
  sums 64, 64, 8, RDN, ALL, NZ, NZ, 0, NZ, PZ, NZ, NZ, NZ, NZ, NZ, NZ
  sums 64, 64, 8, RUP, ALL, NZ, PZ, 0, NZ, PZ, NZ, NZ, NZ, NZ, NZ, NZ
  sums 64, 64, 8, RMM, ALL, NZ, PZ, 0, NZ, PZ, NZ, NZ, NZ, NZ, NZ, NZ
  # the +0 is masked off, so only -0 is summed
  sums 64, 64, 8, RNE, 0xfd, NZ, NZ, 0, NZ, PZ, NZ, NZ, NZ, NZ, NZ, NZ
  # 1 + -1 is +0, and -0 in RDN
  sums 64, 64, 2, RNE, ALL, NZ, PZ, 0, ONE, MONE, NZ, NZ, NZ, NZ, NZ, NZ
  sums 64, 64, 2, RDN, ALL, PZ, NZ, 0, ONE, MONE, NZ, NZ, NZ, NZ, NZ, NZ

  # FP64 NaNs
  sums 64, 64, 8, RNE, ALL, PZ, QNAN, 0, ONE, ONE, ONE, QPAY, ONE, ONE, ONE, ONE
  sums 64, 64, 8, RNE, ALL, PZ, QNAN, NV, ONE, ONE, SNAN, ONE, ONE, ONE, ONE, ONE
  sums 64, 64, 8, RTZ, ALL, PZ, QNAN, NV, ONE, ONE, ONE, ONE, ONE, ONE, ONE, SPAY
  sums 64, 64, 8, RNE, ALL, PZ, QNAN, NV, QPAY, ONE, SNAN, ONE, ONE, ONE, ONE, ONE
  sums 64, 64, 8, RNE, ALL, SNAN, QNAN, NV, ONE, ONE, ONE, ONE, ONE, ONE, ONE, ONE
  sums 64, 64, 8, RNE, ALL, QPAY, QNAN, 0, ONE, ONE, ONE, ONE, ONE, ONE, ONE, ONE
  # NaNs masked off raise nothing
  sums 64, 64, 8, RNE, 0xfb, PZ, SEVEN, 0, ONE, ONE, SNAN, ONE, ONE, ONE, ONE, ONE
  sums 64, 64, 8, RUP, 0xdf, PZ, SEVEN, 0, ONE, ONE, ONE, ONE, ONE, QPAY, ONE, ONE
  sums 64, 64, 8, RNE, 0x7e, ONE, SEVEN, 0, SPAY, ONE, ONE, ONE, ONE, ONE, ONE, QPAY
  # NaNs beyond vl raise nothing
  sums 64, 64, 5, RNE, ALL, TWO, SEVEN, 0, ONE, ONE, ONE, ONE, ONE, SNAN, QPAY, SNAN

  # FP64 infinities
  sums 64, 64, 8, RNE, ALL, PZ, QNAN, NV, ONE, PINF, ONE, ONE, ONE, ONE, NINF, ONE
  sums 64, 64, 8, RDN, ALL, PZ, QNAN, NV, NINF, ONE, ONE, ONE, ONE, ONE, ONE, PINF
  sums 64, 64, 8, RNE, ALL, NINF, QNAN, NV, ONE, ONE, ONE, ONE, ONE, ONE, ONE, PINF
  sums 64, 64, 8, RNE, ALL, PZ, PINF, 0, ONE, PINF, ONE, ONE, ONE, ONE, ONE, ONE
  sums 64, 64, 8, RTZ, ALL, PZ, NINF, 0, ONE, ONE, ONE, ONE, NINF, ONE, ONE, MAX
  sums 64, 64, 8, RNE, 0xfd, PZ, NINF, 0, ONE, PINF, ONE, ONE, ONE, ONE, NINF, ONE
  sums 64, 64, 8, RNE, 0xbf, PZ, PINF, 0, ONE, PINF, ONE, ONE, ONE, ONE, NINF, ONE
  # an infinity before a NaN gives the NaN, with NV only for a signaling one
  sums 64, 64, 8, RNE, ALL, PZ, QNAN, 0, PINF, QPAY, ONE, ONE, ONE, ONE, ONE, ONE
  sums 64, 64, 8, RNE, ALL, NINF, QNAN, NV, ONE, ONE, ONE, SNAN, ONE, ONE, ONE, ONE

  # FP64 overflow
  sums 64, 64, 8, RNE, ALL, PZ, PINF, OFNX, MAX, MAX, PZ, PZ, PZ, PZ, PZ, PZ
  sums 64, 64, 8, RTZ, ALL, PZ, MAX, OFNX, MAX, MAX, PZ, PZ, PZ, PZ, PZ, PZ
  sums 64, 64, 8, RDN, ALL, PZ, MAX, OFNX, MAX, MAX, PZ, PZ, PZ, PZ, PZ, PZ

  # vl = 0 leaves vd as it was and raises nothing, whatever the scalar
  sums 64, 64, 0, RNE, ALL, SNAN, UNTOUCHED, 0, SNAN, SNAN, SNAN, SNAN, SNAN, SNAN, SNAN, SNAN
  fred vfredmin.vs, 64, 64, 0, RNE, ALL, SNAN, UNTOUCHED, 0, SNAN, SNAN, SNAN, SNAN, SNAN, SNAN, SNAN, SNAN
  fred vfredmax.vs, 64, 64, 0, RNE, ALL, QPAY, UNTOUCHED, 0, SNAN, SNAN, SNAN, SNAN, SNAN, SNAN, SNAN, SNAN

  # no active element: the ordered sum returns the scalar, the unordered sum a NaN scalar as the
  # canonical NaN, with NV for a signaling one
  fred vfredosum.vs, 64, 64, 8, RNE, 0, SNAN, SNAN, 0, SNAN, ONE, ONE, ONE, ONE, ONE, ONE, ONE
  fred vfredusum.vs, 64, 64, 8, RNE, 0, SNAN, QNAN, NV, SNAN, ONE, ONE, ONE, ONE, ONE, ONE, ONE
  fred vfredosum.vs, 64, 64, 8, RNE, 0, QPAY, QPAY, 0, SNAN, ONE, ONE, ONE, ONE, ONE, ONE, ONE
  fred vfredusum.vs, 64, 64, 8, RNE, 0, QPAY, QNAN, 0, SNAN, ONE, ONE, ONE, ONE, ONE, ONE, ONE
  sums 64, 64, 8, RDN, 0, NZ, NZ, 0, PZ, PZ, PZ, PZ, PZ, PZ, PZ, PZ
  sums 64, 64, 8, RNE, 0, NINF, NINF, 0, PINF, PINF, PINF, PINF, PINF, PINF, PINF, PINF

  # FP64 minimum and maximum
  fred vfredmin.vs, 64, 64, 8, RNE, ALL, ONE, NZ, 0, PZ, NZ, ONE, ONE, PZ, ONE, ONE, ONE
  fred vfredmax.vs, 64, 64, 8, RNE, ALL, MONE, PZ, 0, NZ, PZ, MONE, NZ, MONE, MONE, MONE, MONE
  fred vfredmin.vs, 64, 64, 8, RNE, ALL, TWO, ONE, 0, TWO, TWO, QPAY, ONE, TWO, TWO, TWO, TWO
  fred vfredmin.vs, 64, 64, 8, RNE, ALL, TWO, ONE, NV, TWO, TWO, SNAN, ONE, TWO, TWO, TWO, TWO
  fred vfredmax.vs, 64, 64, 8, RNE, ALL, QPAY, QNAN, 0, QPAY, QNAN, QPAY, QPAY, QPAY, QPAY, QPAY, QPAY
  fred vfredmax.vs, 64, 64, 8, RNE, ALL, SNAN, QNAN, NV, QPAY, QNAN, QPAY, QPAY, QPAY, QPAY, QPAY, QPAY
  fred vfredmax.vs, 64, 64, 8, RNE, ALL, NINF, PINF, 0, ONE, ONE, PINF, QPAY, ONE, ONE, ONE, ONE
  fred vfredmin.vs, 64, 64, 8, RNE, 0xfe, PZ, NINF, 0, MONE, ONE, ONE, NINF, ONE, ONE, ONE, ONE
  fred vfredmin.vs, 64, 64, 8, RNE, 0x77, PZ, PZ, 0, ONE, ONE, ONE, NINF, ONE, ONE, ONE, SNAN
  fred vfredmax.vs, 64, 64, 8, RNE, 0, SNAN, SNAN, 0, ONE, ONE, ONE, ONE, ONE, ONE, ONE, ONE
  fred vfredmin.vs, 64, 64, 8, RNE, 0, QPAY, QPAY, 0, ONE, ONE, ONE, ONE, ONE, ONE, ONE, ONE

  # FP32
  sums 32, 32, 8, RNE, ALL, NZS, NZX, 0, NZS, NZS, NZS, NZS, NZS, NZS, NZS, NZS
  sums 32, 32, 8, RNE, ALL, PZS, PZS, 0, NZS, NZS, NZS, NZS, NZS, NZS, NZS, NZS
  sums 32, 32, 8, RDN, ALL, PZS, NZX, 0, NZS, NZS, NZS, NZS, NZS, NZS, NZS, NZS
  sums 32, 32, 8, RMM, ALL, NZS, PZS, 0, NZS, NZS, NZS, PZS, NZS, NZS, NZS, NZS
  sums 32, 32, 8, RNE, ALL, PZS, QNANS, 0, ONES, ONES, ONES, QPAYS, ONES, ONES, ONES, ONES
  sums 32, 32, 8, RNE, ALL, PZS, QNANS, NV, ONES, ONES, SNANS, ONES, ONES, ONES, ONES, ONES
  sums 32, 32, 8, RNE, 0xfb, PZS, SEVENS, 0, ONES, ONES, SNANS, ONES, ONES, ONES, ONES, ONES
  sums 32, 32, 8, RNE, ALL, PZS, QNANS, NV, ONES, PINFS, ONES, ONES, ONES, NINFS, ONES, ONES
  sums 32, 32, 8, RNE, 0xdf, PZS, PINFS, 0, ONES, PINFS, ONES, ONES, ONES, NINFS, ONES, ONES
  sums 32, 32, 8, RUP, ALL, PZS, NINFX, 0, ONES, ONES, NINFS, ONES, ONES, ONES, ONES, MAXS
  sums 32, 32, 8, RNE, ALL, PZS, PINFS, OFNX, MAXS, MAXS, PZS, PZS, PZS, PZS, PZS, PZS
  sums 32, 32, 8, RTZ, ALL, PZS, MAXS, OFNX, MAXS, MAXS, PZS, PZS, PZS, PZS, PZS, PZS
  sums 32, 32, 0, RNE, ALL, SNANS, 0x5a5a5a5a, 0, SNANS, SNANS, SNANS, SNANS, SNANS, SNANS, SNANS, SNANS
  fred vfredosum.vs, 32, 32, 8, RNE, 0, SNANS, SNANS, 0, SNANS, ONES, ONES, ONES, ONES, ONES, ONES, ONES
  fred vfredusum.vs, 32, 32, 8, RNE, 0, SNANS, QNANS, NV, SNANS, ONES, ONES, ONES, ONES, ONES, ONES, ONES
  fred vfredmin.vs, 32, 32, 8, RNE, ALL, ONES, NZX, 0, PZS, NZS, ONES, ONES, PZS, ONES, ONES, ONES
  fred vfredmax.vs, 32, 32, 8, RNE, ALL, SNANS, QNANS, NV, QPAYS, QNANS, QPAYS, QPAYS, QPAYS, QPAYS, QPAYS, QPAYS

  # widening sums: FP32 operands into an FP64 scalar
  wsums 8, RNE, ALL, NZ, NZ, 0, NZS, NZS, NZS, NZS, NZS, NZS, NZS, NZS
  wsums 8, RNE, ALL, PZ, PZ, 0, NZS, NZS, NZS, NZS, NZS, NZS, NZS, NZS
  wsums 8, RDN, ALL, PZ, NZ, 0, NZS, NZS, NZS, NZS, NZS, NZS, NZS, NZS
  wsums 8, RNE, ALL, PZ, QNAN, 0, ONES, ONES, ONES, QPAYS, ONES, ONES, ONES, ONES
  wsums 8, RNE, ALL, PZ, QNAN, NV, ONES, ONES, ONES, SNANS, ONES, ONES, ONES, ONES
  wsums 8, RNE, 0xf7, PZ, SEVEN, 0, ONES, ONES, ONES, SNANS, ONES, ONES, ONES, ONES
  wsums 8, RNE, ALL, PZ, QNAN, NV, PINFS, NINFS, ONES, ONES, ONES, ONES, ONES, ONES
  wsums 8, RNE, ALL, NINF, NINF, 0, MAXS, MAXS, MAXS, MAXS, ONES, ONES, ONES, ONES
  wsums 8, RNE, ALL, PZ, 0x47ffffffe0000000, 0, MAXS, MAXS, PZS, PZS, PZS, PZS, PZS, PZS
  wsums 0, RNE, ALL, SNAN, UNTOUCHED, 0, SNANS, SNANS, SNANS, SNANS, SNANS, SNANS, SNANS, SNANS
  fred vfwredosum.vs, 32, 64, 8, RNE, 0, SNAN, SNAN, 0, SNANS, ONES, ONES, ONES, ONES, ONES, ONES, ONES
  fred vfwredusum.vs, 32, 64, 8, RNE, 0, SNAN, QNAN, NV, SNANS, ONES, ONES, ONES, ONES, ONES, ONES, ONES

  fsrmi RNE
  tb_finish
  tb_handler

  .section .data
resume_table: .dword 0
