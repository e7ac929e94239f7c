# classes: int,mem,misalign,mask
# misaligned loads and stores fault at the first active element with cause 4 or 6; elements before
# it are written, masked-off misaligned elements never fault, and byte-sized accesses never do
#include "tb.inc"
  tb_start
  li s0, TCM + 0x8000
  li s8, 0x5a
  vsetvli s9, x0, e8, m8, tu, mu
  vmv.v.x v8, s8
  vs8r.v v8, (s0)
  vl8re8.v v16, (s0)

  # element 0 misaligned
  vsetivli x0, 16, e32, m1, tu, mu
  addi s9, s0, 2
  vle32.v v1, (s9)
  vse32.v v16, (s9)
  addi s9, s0, 4
  vsetivli x0, 8, e64, m1, tu, mu
  vle64.v v2, (s9)
  vse64.v v16, (s9)
  addi s9, s0, 1
  vsetivli x0, 8, e16, m1, tu, mu
  vle16.v v3, (s9)
  vse16.v v16, (s9)

  # first active element 5, every earlier one masked off
  li s8, 0xe0
  vsetivli x0, 8, e8, m1, tu, mu
  vmv.v.x v0, s8
  vsetivli x0, 8, e32, m1, tu, mu
  addi s9, s0, 0x102
  vle32.v v4, (s9), v0.t
  vse32.v v16, (s9), v0.t

  # every element masked off: no fault and nothing written
  vmv.v.i v0, 0
  vle32.v v5, (s9), v0.t
  vse32.v v16, (s9), v0.t

  # whole-register and mask accesses
  addi s9, s0, 0x202
  vl1re32.v v6, (s9)
  vs1r.v v16, (s9)
  vl2re16.v v6, (s9)
  addi s9, s0, 0x203
  vl1re8.v v7, (s9)
  vs1r.v v16, (s9)
  vlm.v v8, (s9)
  vsm.v v16, (s9)
  vsetivli x0, 8, e64, m1, tu, mu
  vle8.v v9, (s9)
  vse8.v v16, (s9)

  # a nonzero vstart moves the fault to that element
  vsetivli x0, 8, e32, m1, tu, mu
  addi s9, s0, 0x302
  csrwi vstart, 7
  vle32.v v10, (s9)

  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
