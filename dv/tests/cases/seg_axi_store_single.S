# classes: int,mem,seg,stride,idx,axi
# Segment stores to AXI are single writes of the element size, one per active field, in segment order and
# field order within a segment, never merged: nf 2 to 8, EEW 8 to 64, a mask, a strided and an ordered
# indexed form, and a resumed one. The window lists every AW in order
#include "tb.inc"
  tb_start
  li s11, 64
  vsetvli x0, s11, e8, m8, ta, ma
  vid.v v8
  vadd.vi v8, v8, 1
  li s0, 0x80100100
  li t0, 1
  li t1, 2

  vsetvli x0, t0, e8, m1, ta, ma
  vsseg2e8.v v8, (s0)
  addi s0, s0, 0x100
  vsseg8e8.v v8, (s0)
  addi s0, s0, 0x100
  vsetvli x0, t1, e16, m1, ta, ma
  vsseg3e16.v v8, (s0)
  addi s0, s0, 0x100
  vsetvli x0, t0, e32, m1, ta, ma
  vsseg4e32.v v8, (s0)
  addi s0, s0, 0x100
  vsetvli x0, t1, e64, m1, ta, ma
  vsseg2e64.v v8, (s0)

  # segments 1 and 3 active
  addi s0, s0, 0x100
  li t2, 4
  vsetvli x0, t2, e8, m1, ta, ma
  vmv.v.i v0, 10
  vsseg2e8.v v8, (s0), v0.t

  # strided, stride 64
  addi s0, s0, 0x100
  li t3, 64
  vsetvli x0, t1, e16, m1, ta, ma
  vssseg2e16.v v8, (s0), t3

  # ordered indexed, offsets 0x40 and 0
  addi s0, s0, 0x100
  vsetvli x0, t1, e32, m1, ta, ma
  vmv.v.i v20, 0
  li t4, 0x40
  vmv.s.x v20, t4
  vsoxseg2ei32.v v8, (s0), v20

  addi s0, s0, 0x100
  vsetvli x0, t0, e8, m1, ta, ma
  vsseg5e8.v v8, (s0)
  addi s0, s0, 0x100
  vsetvli x0, t0, e16, m1, ta, ma
  vsseg7e16.v v8, (s0)
  addi s0, s0, 0x100
  vsetvli x0, t0, e32, m1, ta, ma
  vsseg6e32.v v8, (s0)
  addi s0, s0, 0x100
  vsetvli x0, t0, e64, m1, ta, ma
  vsseg3e64.v v8, (s0)

  # resumed at segment 1
  addi s0, s0, 0x100
  vsetvli x0, t1, e16, m1, ta, ma
  csrwi vstart, 1
  vsseg4e16.v v8, (s0)
  fence
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "max_cycles 20000\n"
  .ascii "axi_window 0x80100000 0x1000\n"
  .ascii "aw 0x80100100 0 0\n"
  .ascii "aw 0x80100101 0 0\n"
  .ascii "aw 0x80100200 0 0\n"
  .ascii "aw 0x80100201 0 0\n"
  .ascii "aw 0x80100202 0 0\n"
  .ascii "aw 0x80100203 0 0\n"
  .ascii "aw 0x80100204 0 0\n"
  .ascii "aw 0x80100205 0 0\n"
  .ascii "aw 0x80100206 0 0\n"
  .ascii "aw 0x80100207 0 0\n"
  .ascii "aw 0x80100300 0 1\n"
  .ascii "aw 0x80100302 0 1\n"
  .ascii "aw 0x80100304 0 1\n"
  .ascii "aw 0x80100306 0 1\n"
  .ascii "aw 0x80100308 0 1\n"
  .ascii "aw 0x8010030a 0 1\n"
  .ascii "aw 0x80100400 0 2\n"
  .ascii "aw 0x80100404 0 2\n"
  .ascii "aw 0x80100408 0 2\n"
  .ascii "aw 0x8010040c 0 2\n"
  .ascii "aw 0x80100500 0 3\n"
  .ascii "aw 0x80100508 0 3\n"
  .ascii "aw 0x80100510 0 3\n"
  .ascii "aw 0x80100518 0 3\n"
  .ascii "aw 0x80100602 0 0\n"
  .ascii "aw 0x80100603 0 0\n"
  .ascii "aw 0x80100606 0 0\n"
  .ascii "aw 0x80100607 0 0\n"
  .ascii "aw 0x80100700 0 1\n"
  .ascii "aw 0x80100702 0 1\n"
  .ascii "aw 0x80100740 0 1\n"
  .ascii "aw 0x80100742 0 1\n"
  .ascii "aw 0x80100840 0 2\n"
  .ascii "aw 0x80100844 0 2\n"
  .ascii "aw 0x80100800 0 2\n"
  .ascii "aw 0x80100804 0 2\n"
  .ascii "aw 0x80100900 0 0\n"
  .ascii "aw 0x80100901 0 0\n"
  .ascii "aw 0x80100902 0 0\n"
  .ascii "aw 0x80100903 0 0\n"
  .ascii "aw 0x80100904 0 0\n"
  .ascii "aw 0x80100a00 0 1\n"
  .ascii "aw 0x80100a02 0 1\n"
  .ascii "aw 0x80100a04 0 1\n"
  .ascii "aw 0x80100a06 0 1\n"
  .ascii "aw 0x80100a08 0 1\n"
  .ascii "aw 0x80100a0a 0 1\n"
  .ascii "aw 0x80100a0c 0 1\n"
  .ascii "aw 0x80100b00 0 2\n"
  .ascii "aw 0x80100b04 0 2\n"
  .ascii "aw 0x80100b08 0 2\n"
  .ascii "aw 0x80100b0c 0 2\n"
  .ascii "aw 0x80100b10 0 2\n"
  .ascii "aw 0x80100b14 0 2\n"
  .ascii "aw 0x80100c00 0 3\n"
  .ascii "aw 0x80100c08 0 3\n"
  .ascii "aw 0x80100c10 0 3\n"
  .ascii "aw 0x80100d08 0 1\n"
  .ascii "aw 0x80100d0a 0 1\n"
  .ascii "aw 0x80100d0c 0 1\n"
  .ascii "aw 0x80100d0e 0 1\n"
