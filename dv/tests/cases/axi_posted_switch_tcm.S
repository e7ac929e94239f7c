# classes: int,mem,axi,axierr
# spike: no
# a store whose first sixteen elements form one AXI burst just below the TCM and whose last sixteen
# fall in TCM words 0 to 15; the burst gets SLVERR 60 cycles after its last beat. Posted writes are
# switched off once the burst's address is taken, and the store keeps its posted mode: it traps at
# element 0 with the TCM words unchanged. The same store with posted writes on, and off, for the
# whole store ends alike
#include "tb.inc"
  tb_start
  li t6, 32
  vsetvli x0, t6, e64, m4, ta, ma
  li s0, TCM + 0x1000
  vle64.v v8, (s0)
  li s5, TCM - 128

  # posted, switched off while the burst is open
  apb_write 0x020, 1
  apb_write 0x004, 0x3
  vse64.v v8, (s5)
  tb_expect_fault 1, 7, 0, 10
  apb_read s1, 0x004
  tb_expect s1, 0x2, 11
  jal ra, check_store

  # posted for the whole store
  apb_write 0x020, 1
  apb_write 0x004, 0x3
  vse64.v v8, (s5)
  tb_expect_fault 2, 7, 0, 30
  jal ra, check_store

  # precise for the whole store
  apb_write 0x020, 1
  apb_write 0x004, 0x2
  vse64.v v8, (s5)
  tb_expect_fault 3, 7, 0, 40
  jal ra, check_store
  tb_pass

# the fault log names element 0 of the failing burst, which counts its sixteen elements, and TCM
# words 0 to 15 still hold their first values
check_store:
  mv s9, ra
  apb_read s1, 0x030
  tb_expect s1, 16, 21
  tb_expect_flog 0x671, 0, 0x0FFFFF80, 20
  li s2, TCM
  la s3, tcm_words
  li s4, 16
1:
  ld s6, 0(s2)
  ld s7, 0(s3)
  tb_expect_reg s6, s7, 22
  addi s2, s2, 8
  addi s3, s3, 8
  addi s4, s4, -1
  bnez s4, 1b
  mv ra, s9
  ret

  tb_handler
  .section .data
  .align 3
resume_table: .dword 0
tcm_words:
  .dword 0x5A5A000000000000, 0x5A5A000000000001, 0x5A5A000000000002, 0x5A5A000000000003
  .dword 0x5A5A000000000004, 0x5A5A000000000005, 0x5A5A000000000006, 0x5A5A000000000007
  .dword 0x5A5A000000000008, 0x5A5A000000000009, 0x5A5A00000000000A, 0x5A5A00000000000B
  .dword 0x5A5A00000000000C, 0x5A5A00000000000D, 0x5A5A00000000000E, 0x5A5A00000000000F
  .section .tcm, "aw"
  .dword 0x5A5A000000000000, 0x5A5A000000000001, 0x5A5A000000000002, 0x5A5A000000000003
  .dword 0x5A5A000000000004, 0x5A5A000000000005, 0x5A5A000000000006, 0x5A5A000000000007
  .dword 0x5A5A000000000008, 0x5A5A000000000009, 0x5A5A00000000000A, 0x5A5A00000000000B
  .dword 0x5A5A00000000000C, 0x5A5A00000000000D, 0x5A5A00000000000E, 0x5A5A00000000000F
  .org 0x1000
  .rept 32
  .dword 0x0123456789ABCDEF
  .endr
  .section .tbcfg
  .ascii "region 0x0FFFFF80 0x80 slverr\n"
  .ascii "latency 60 60\n"
  .ascii "apb_on aw 0x0FFFFF80 0x004 0x2\n"
