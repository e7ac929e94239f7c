# classes: int,mem,pmp
# machine-mode accesses: an unlocked region's permissions are not applied, a locked one's are, and an
# address that no region matches is allowed
#include "tb.inc"
  tb_start

  # 0 napot 4k none unlocked, 1 napot 4k r locked, 2 napot 4k none locked inside region 3, 3 napot 32k rw
  li s8, ((TCM + 0x8000) >> 2) | 0x1ff
  csrw pmpaddr0, s8
  li s8, ((TCM + 0x9000) >> 2) | 0x1ff
  csrw pmpaddr1, s8
  li s8, ((TCM + 0xa000) >> 2) | 0x1ff
  csrw pmpaddr2, s8
  li s8, ((TCM + 0x8000) >> 2) | 0xfff
  csrw pmpaddr3, s8
  li s8, 0x1b989918
  csrw pmpcfg0, s8

  li s0, TCM
  vsetvli s8, x0, e64, m8, tu, mu
  vle64.v v16, (s0)
  vsetivli x0, 16, e64, m2, tu, mu

  # unlocked read-only page: loads and stores pass
  li s1, TCM + 0x8000
  vse64.v v16, (s1)
  vle64.v v2, (s1)

  # locked read-only page: the store faults at its first element in the page
  li s1, TCM + 0x8fc0
  vse64.v v16, (s1)
  vle64.v v4, (s1)

  # locked no-access page inside a read-write region
  li s1, TCM + 0x9fe0
  vle64.v v6, (s1)
  vse64.v v18, (s1)

  # no region matches
  li s1, TCM + 0x10000
  vse64.v v16, (s1)
  vle64.v v8, (s1)

  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tcm, "aw"
  .set n, 1
  .rept 512
  .dword (n * 0x9e3779b97f4a7c15) ^ (n << 7)
  .set n, n + 1
  .endr
