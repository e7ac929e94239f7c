# classes: int,mem,axi,axierr
# posted writes: a burst in the middle of a store fails while later bursts are in flight; the fault lands on
# the failing burst, FLOG_WRITTEN covers every later element the target performed, and the AXI_ERROR
# interrupt is raised
#include "tb.inc"
  tb_start
  apb_write 0x004, 0x3
  apb_write 0x010, 0x17
  apb_write 0x020, 1

  # four bursts of sixteen elements, the second burst fails
  li t6, 64
  vsetvli x0, t6, e64, m8, ta, ma
  vid.v v8
  vadd.vi v8, v8, 1
  li s5, 0x800B0000
  vse64.v v8, (s5)
  tb_expect_fault 1, 7, 16, 10
  fence
  apb_read s1, 0x00C
  tb_expect s1, 0x10, 11
  apb_read s1, 0x020
  tb_expect s1, 0x671, 12
  apb_read s1, 0x024
  tb_expect s1, 16, 13
  apb_read s1, 0x028
  tb_expect s1, 0x800B0080, 14
  apb_read s2, 0x030

  # elements 0 to 15 written, 16 to 31 not, and at most FLOG_WRITTEN of 32 to 63
  li s3, 0
  li s4, 0
1:
  slli t6, s3, 3
  add t6, t6, s5
  ld s1, 0(t6)
  addi s7, s3, 1
  li t5, 16
  bgeu s3, t5, 2f
  beq s1, s7, 4f
  tb_fail 15
2:
  li t5, 32
  bgeu s3, t5, 3f
  beqz s1, 4f
  tb_fail 16
3:
  beqz s1, 4f
  beq s1, s7, 5f
  tb_fail 17
5:
  addi s4, s4, 1
4:
  addi s3, s3, 1
  li t5, 64
  bltu s3, t5, 1b
  bleu s4, s2, 6f
  tb_fail 18
6:
  li t5, 48
  bleu s2, t5, 7f
  tb_fail 19
7:

  # the interrupt ends with the status bit, and a posted store without an error completes
  apb_write 0x00C, 0x10
  apb_read s1, 0x00C
  tb_expect s1, 0, 21
  li s6, 0x800B1000
  vse64.v v8, (s6)
  fence
  ld s1, 248(s6)
  tb_expect s1, 32, 22
  apb_write 0x004, 0x2
  tb_pass
  tb_handler
  .section .data
resume_table: .dword 0
  .section .tbcfg
  .ascii "region 0x800B0080 0x80 slverr\n"
  .ascii "latency 20 40\n"
