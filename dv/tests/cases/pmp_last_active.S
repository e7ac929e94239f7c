# classes: int,mem,pmp,mask
# user-mode accesses under eight PMP regions: the lowest-numbered matching region decides, an element
# only partly inside that region faults, the faulting element is the last active one while earlier
# ones are masked off, and masked-off elements in a forbidden region never fault
#include "tb.inc"
  tb_start

  # 0 napot 4k none, 1 na4 rw, 2 napot 4k r, 3 napot 32k rw, 5 tor r, 6 napot 32k rw, 7 all rwx
  li s8, ((TCM + 0x4000) >> 2) | 0x1ff
  csrw pmpaddr0, s8
  li s8, (TCM + 0x5004) >> 2
  csrw pmpaddr1, s8
  li s8, ((TCM + 0x6000) >> 2) | 0x1ff
  csrw pmpaddr2, s8
  li s8, (TCM >> 2) | 0xfff
  csrw pmpaddr3, s8
  li s8, (TCM + 0x9000) >> 2
  csrw pmpaddr4, s8
  li s8, (TCM + 0x9100) >> 2
  csrw pmpaddr5, s8
  li s8, ((TCM + 0x8000) >> 2) | 0xfff
  csrw pmpaddr6, s8
  li s8, -1
  csrw pmpaddr7, s8
  li s8, 0x1f1b09001b191318
  csrw pmpcfg0, s8
  li s8, 0x1800
  csrc mstatus, s8
  la s8, user
  csrw mepc, s8
  mret

user:
  li s0, TCM
  li s1, TCM + 0x8000
  vsetvli s8, x0, e64, m8, tu, mu
  vle64.v v16, (s0)
  vadd.vi v16, v16, 3

  # the last active element in the no-access page, the rest masked off
  li s2, TCM + 0x3fc0
  vsetivli x0, 16, e64, m2, tu, mu
  la s9, masks
  vlm.v v0, (s9)
  vle64.v v4, (s2), v0.t
  addi s9, s9, 2
  vlm.v v0, (s9)
  vle64.v v4, (s2), v0.t
  addi s9, s9, 2
  vlm.v v0, (s9)
  vle64.v v6, (s2), v0.t

  # the same for stores, in the read-only tor range
  li s2, TCM + 0x8fc0
  addi s9, s9, -4
  vlm.v v0, (s9)
  vse64.v v16, (s2), v0.t
  addi s9, s9, 2
  vlm.v v0, (s9)
  vse64.v v16, (s2), v0.t
  addi s9, s9, 2
  vlm.v v0, (s9)
  vse64.v v16, (s2), v0.t

  # a read-only page inside a read-write region: loads pass, stores fault
  li s2, TCM + 0x5ff0
  vsetivli x0, 8, e32, m1, tu, mu
  vle32.v v8, (s2)
  vse32.v v16, (s2)

  # a four-byte region inside a read-write one: a wider element that covers it in part faults
  li s2, TCM + 0x5000
  vsetivli x0, 4, e32, m1, tu, mu
  vle32.v v9, (s2)
  vsetivli x0, 2, e64, m1, tu, mu
  vle64.v v10, (s2)
  addi s2, s2, 8
  vle64.v v11, (s2)

  # across the top of the tor range with the read-only part masked off
  li s2, TCM + 0x90fc
  li s8, 0xf0
  vsetivli x0, 8, e8, m1, tu, mu
  vmv.v.x v0, s8
  vse8.v v16, (s2), v0.t
  vse8.v v16, (s2)
  li s2, TCM + 0x8ff8
  vse8.v v16, (s2), v0.t

  tb_pass
  tb_handler
  .section .tcm, "aw"
masks:
  .byte 0x00, 0x80, 0xff, 0x80, 0xff, 0x00
  .section .data
resume_table: .dword 0
