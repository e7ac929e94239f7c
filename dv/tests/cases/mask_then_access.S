# classes: int,mem,stride,idx,mask
# masked unit-stride, strided and indexed loads and stores right behind the instruction that writes
# their mask, with none to five independent instructions between them and every older instruction
# gone from the window. The old mask has no active element in chunks 1 and 2 and the new one has,
# so an access that takes its chunks from the old mask skips elements that it must move. Last, mask
# loads followed by 0 to 11 loops of scalar instructions before the accesses
#include "tb.inc"

# one case: old mask, empty window, new mask from a compare or a mask load, \gap other instructions,
# then the access
.macro case producer, gap, access
  vsetvli x0, a1, e8, m2, ta, mu
  vlm.v v0, (s2)
  csrr t3, vl
  .if \producer
  vlm.v v0, (s3)
  .else
  vmsne.vi v0, v20, 0
  .endif
  .rept \gap
  vadd.vi v30, v30, 1
  .endr
  \access
  csrr t3, vl
  addi s1, s1, 256
.endm

.macro gaps access
  case 0, 0, "\access"
  case 1, 0, "\access"
  case 0, 1, "\access"
  case 1, 1, "\access"
  case 0, 2, "\access"
  case 1, 3, "\access"
  case 0, 5, "\access"
  case 1, 5, "\access"
.endm

  tb_start
  li s0, TCM
  li s1, TCM + 0x4000
  la s2, old_mask
  la s3, new_mask
  li s11, 3
  li a1, 128
  vsetvli x0, a1, e8, m2, ta, mu
  vle8.v v16, (s0)
  vor.vi v20, v16, 1
  vid.v v24
  vadd.vv v24, v24, v24

  gaps "vse8.v v16, (s1), v0.t"
  gaps "vle8.v v12, (s1), v0.t"
  gaps "vsse8.v v16, (s1), s11, v0.t"
  gaps "vlse8.v v12, (s1), s11, v0.t"
  gaps "vsuxei8.v v16, (s1), v24, v0.t"
  gaps "vluxei8.v v12, (s1), v24, v0.t"

  # mask loads followed by scalar instructions only, so the access is allocated in the cycles
  # around the mask load's completion
  li s4, 0
  li s5, 12
1:
  vsetvli x0, a1, e8, m2, ta, mu
  vlm.v v0, (s2)
  csrr t3, vl
  vlm.v v0, (s3)
  mv t4, s4
2:
  beqz t4, 3f
  addi t4, t4, -1
  j 2b
3:
  vse8.v v16, (s1), v0.t
  vle8.v v12, (s1), v0.t
  vsuxei8.v v16, (s1), v24, v0.t
  csrr t3, vl
  addi s1, s1, 256
  addi s4, s4, 1
  blt s4, s5, 1b

  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tcm, "aw"
old_mask: .dword 0x00000000ffffffff, 0xffffffff00000000
new_mask: .dword 0x5555aaaa0ff0f00f, 0x3c3cc3c300ff00ff
  .set n, 1
  .rept 64
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 3)
  .set n, n + 1
  .endr
