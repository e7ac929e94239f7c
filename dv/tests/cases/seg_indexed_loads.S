# classes: int,mem,idx,seg,mask
# ordered and unordered indexed segment loads from the TCM and from AXI memory: two to eight fields,
# index widths 8 to 64, masked and unmasked, with repeated and descending offsets
#include "tb.inc"
  tb_start
  li s0, TCM + 0x4000
  li s1, 0x80080000
  la s2, offsets
  la s3, masks

  # unordered, two fields of 32 bits, byte indices
  vsetivli x0, 16, e8, m1, ta, ma
  vle8.v v24, (s2)
  vsetivli x0, 16, e32, m4, ta, mu
  vluxseg2ei8.v v8, (s0), v24

  # ordered, three fields of 16 bits, 16-bit indices, masked
  vsetivli x0, 8, e16, m1, ta, mu
  addi t0, s2, 0x40
  vle16.v v24, (t0)
  vlm.v v0, (s3)
  vloxseg3ei16.v v1, (s0), v24, v0.t

  # ordered, eight fields of 8 bits, 32-bit indices
  vsetivli x0, 4, e32, m1, ta, ma
  addi t0, s2, 0x80
  vle32.v v24, (t0)
  vsetivli x0, 4, e8, m1, ta, ma
  vloxseg8ei32.v v16, (s0), v24

  # unordered, four fields of 64 bits, 64-bit indices, from AXI memory
  vsetivli x0, 4, e64, m1, ta, ma
  addi t0, s2, 0xc0
  vle64.v v24, (t0)
  vluxseg4ei64.v v4, (s1), v24

  # ordered, two fields of 64 bits at LMUL 4 with repeated offsets, masked
  vsetivli x0, 16, e64, m4, ta, mu
  addi t0, s2, 0x100
  vle64.v v24, (t0)
  addi t0, s3, 8
  vlm.v v0, (t0)
  vloxseg2ei64.v v8, (s0), v24, v0.t

  # resumed from a nonzero vstart
  vsetivli x0, 8, e16, m1, ta, ma
  addi t0, s2, 0x40
  vle16.v v24, (t0)
  csrwi vstart, 3
  vluxseg5ei16.v v16, (s0), v24

  # the loaded fields stored back to TCM, so the final memory check sees them too
  li t0, TCM + 0xc000
  vs8r.v v0, (t0)
  li t0, TCM + 0xd000
  vs8r.v v8, (t0)
  li t0, TCM + 0xe000
  vs8r.v v16, (t0)
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .align 6
offsets:
  .byte 0, 8, 16, 24, 120, 96, 64, 32, 4, 12, 200, 236, 8, 8, 0, 128
  .space 48
  .hword 0x0000, 0x0606, 0x0010, 0x1e00, 0x0100, 0x0006, 0x0200, 0x0ffa
  .space 48
  .word 0x0000, 0x0008, 0x0ff8, 0x0400
  .space 48
  .dword 0x0000, 0x0100, 0x0020, 0x1fe0
  .space 32
  .dword 0x000, 0x010, 0x010, 0x200, 0x030, 0x040, 0x000, 0x800
  .dword 0x100, 0x0f0, 0x0e0, 0x0d0, 0x0c0, 0x0c0, 0x0c0, 0x0a0
  .align 3
masks:
  .byte 0xb5, 0, 0, 0, 0, 0, 0, 0
  .byte 0x6e, 0xd3, 0, 0, 0, 0, 0, 0
  .section .l2data, "aw"
  .rept 1024
  .dword 0x0123456789abcdef, 0xfedcba9876543210
  .endr
  .section .tcm, "aw"
  .set n, 0
  .rept 2048
  .dword (n << 32) | (n * 0x1357 + 0x2468)
  .set n, n + 1
  .endr
