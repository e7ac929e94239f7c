# classes: int,mem,ecc,idx,mask,axi
# a double-bit error in the first of two back-to-back stores: the first store traps at the element of
# the failing word and resumes, and nothing of the second store is written. The second store's address
# is a base plus mcause << 8, zero on its first issue and 0x700 after the trap, so a write left from the
# flushed first issue stays in memory for the final compare. The second store covers full words after
# the failing one, the bytes the first store masks off, a partial word on the failing word itself,
# every word of an ordered scatter, or the rest of the failing word of a one-byte first store; or it
# has AXI elements, which must not reach the bus before the trap. Last, a double-bit error under a
# full-word store is replaced by it, and a partial store right behind reads the new word without a fault
#include "tb.inc"

.macro inject addr
  li s8, \addr
  li s9, TB_CTRL
  sd s8, 0(s9)
.endm

# exactly \count traps so far, the last a store access fault
.macro expect_store_fault count, code
  la t6, fault_count
  ld t5, 0(t6)
  tb_expect t5, \count, \code
  la t6, fault_log + (\count & 63) * 16
  ld t5, 0(t6)
  tb_expect t5, 7, \code
.endm

  tb_start
  li s0, TCM
  li a1, 64
  vsetvli x0, a1, e64, m8, ta, mu
  vle64.v v8, (s0)
  addi s9, s0, 512
  vle64.v v16, (s9)
  vsetivli x0, 8, e64, m1, ta, mu
  vadd.vi v1, v9, 1
  vadd.vi v2, v10, 2
  vadd.vi v3, v11, 3
  li t0, 0x7e5a3c96e10ff0a5
  vmv.v.x v0, t0
  li a1, 64
  vsetvli x0, a1, e8, m1, ta, mu
  vid.v v24
  li t0, 9
  vmul.vx v24, v24, t0
  vid.v v25
  vsll.vi v25, v25, 3

  # masked byte store failing at word 5, full words of another region behind it
  li s1, TCM + 0xc000
  inject TCM + 0xc028
  li t0, 0
  li a1, 64
  vsetvli x0, a1, e8, m1, ta, mu
case_a:
  vse8.v v1, (s1), v0.t
  slli a5, t0, 8
  add a5, a5, s1
  addi a5, a5, 0x100
  vsetivli x0, 8, e64, m1, ta, mu
  vse64.v v2, (a5)
  expect_store_fault 1, 10

  # the same, the second store on every byte of the first one's words
  li s1, TCM + 0xd000
  inject TCM + 0xd010
  li t0, 0
  li a1, 64
  vsetvli x0, a1, e8, m1, ta, mu
case_b:
  vse8.v v1, (s1), v0.t
  slli a5, t0, 8
  add a5, a5, s1
  vse8.v v2, (a5)
  expect_store_fault 2, 20

  # failing last word, a partial second store on that word and the next ones
  li s1, TCM + 0xe000
  inject TCM + 0xe038
  li t0, 0
  addi s10, s1, 4
  vsetivli x0, 14, e32, m1, ta, mu
case_c:
  vse32.v v1, (s10)
  slli a5, t0, 8
  add a5, a5, s1
  addi a5, a5, 58
  vsetivli x0, 16, e16, m1, ta, mu
  vse16.v v2, (a5)
  expect_store_fault 3, 30

  # ordered scatter failing at element 9, full words over all its words behind it
  li s1, TCM + 0xf000
  inject TCM + 0xf050
  li t0, 0
  vsetivli x0, 16, e8, m1, ta, mu
case_d:
  vsoxei8.v v3, (s1), v24
  slli a5, t0, 8
  add a5, a5, s1
  vsetivli x0, 16, e64, m2, ta, mu
  vse64.v v8, (a5)
  expect_store_fault 4, 40

  # long masked store failing in the middle, full words over all of it behind
  li s1, TCM + 0x10000
  inject TCM + 0x10060
  li t0, 0
  addi s10, s1, 3
  li a1, 200
  vsetvli x0, a1, e8, m4, ta, mu
case_e:
  vse8.v v16, (s10), v0.t
  slli a5, t0, 9
  add a5, a5, s1
  li a1, 32
  vsetvli x0, a1, e64, m4, ta, mu
  vse64.v v8, (a5)
  expect_store_fault 5, 50

  # unordered scatter failing at element 9, a masked partial store over its words behind it
  li s1, TCM + 0x11000
  inject TCM + 0x11050
  li t0, 0
  vsetivli x0, 16, e8, m1, ta, mu
case_f:
  vsuxei8.v v3, (s1), v24
  slli a5, t0, 8
  add a5, a5, s1
  li a1, 64
  vsetvli x0, a1, e16, m2, ta, mu
  vse16.v v16, (a5), v0.t
  expect_store_fault 6, 60

  # an AXI store behind the failing store: it must not reach the bus before the trap
  li s1, TCM + 0x13000
  la s2, l2_buffer
  inject TCM + 0x13010
  li t0, 0
  li a1, 64
  vsetvli x0, a1, e8, m1, ta, mu
case_g:
  vse8.v v1, (s1), v0.t
  slli a5, t0, 6
  add a5, a5, s2
  vsetivli x0, 4, e64, m1, ta, mu
  vse64.v v2, (a5)
  expect_store_fault 7, 62

  # a scatter with elements in the TCM and on AXI behind the failing store
  li s1, TCM + 0x13800
  inject TCM + 0x13828
  li t0, 0
  vsetivli x0, 4, e64, m1, tu, mu
  vid.v v26
  vsll.vi v26, v26, 3
  sub t1, s2, s1
  addi t1, t1, 0x200
  vmv.s.x v26, t1
  li a1, 64
  vsetvli x0, a1, e8, m1, ta, mu
case_h:
  vse8.v v1, (s1), v0.t
  slli a5, t0, 6
  add a5, a5, s1
  vsetivli x0, 4, e64, m1, ta, mu
  vsuxei64.v v3, (a5), v26
  expect_store_fault 8, 64

  # the first store writes one byte of the failing word and the second the other seven: the first
  # store alone leaves the word partial, so it traps, and the second never covers it for the first
  li s1, TCM + 0x14000
  inject TCM + 0x14000
  li t0, 0
  vsetivli x0, 1, e8, m1, ta, mu
case_i:
  vse8.v v1, (s1)
  slli a5, t0, 8
  add a5, a5, s1
  addi a5, a5, 1
  vsetivli x0, 7, e8, m1, ta, mu
  vse8.v v2, (a5)
  expect_store_fault 9, 66

  # full words over a failing word, then partial stores on it: no trap
  li s1, TCM + 0x12000
  inject TCM + 0x12018
  vsetivli x0, 8, e64, m1, ta, mu
  vse64.v v1, (s1)
  vsetivli x0, 3, e8, m1, ta, mu
  addi s10, s1, 25
  vse8.v v2, (s10)
  vsetivli x0, 8, e64, m1, ta, mu
  vle64.v v4, (s1)
  inject TCM + 0x12058
  vsetivli x0, 8, e64, m1, ta, mu
  addi s10, s1, 64
  vsoxei8.v v2, (s10), v25
  vsetivli x0, 16, e8, m1, ta, mu
  addi s10, s1, 0x5a
  vse8.v v3, (s10)
  expect_store_fault 9, 70

  tb_pass
  tb_handler
  .section .data
resume_table: .dword case_a, case_b, case_c, case_d, case_e, case_f, case_g, case_h, case_i, 0
  .section .l2data, "aw"
  .align 6
l2_buffer:
  .space 1024
  .section .tcm, "aw"
  .set n, 1
  .rept 128
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 9)
  .set n, n + 1
  .endr
