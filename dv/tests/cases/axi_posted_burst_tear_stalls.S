# classes: int,mem,axi,axierr
# The program of axi_posted_burst_tear with AWREADY, WREADY and the responses stalled at random and B 4 to
# 8 cycles after the last beat, so that an error response meets bursts whose addresses wait at the port.
# A burst whose address was taken before the error is sent whole and counted, and none taken later is sent
#include "posted_tear.inc"
  .section .tbcfg
  .ascii "stalls 0.5 0.7\n"
  .ascii "axi_fault_latency\n"
  .ascii "latency 4 8\n"
  .ascii "region 0x90000000 0x80 slverr\n"
  .ascii "region 0x90001080 0x80 slverr\n"
  .ascii "axi_window 0x90000000 0x200 prefix\n"
  .ascii "aw 0x90000000 7 4\n"
  .ascii "aw 0x90000080 7 4\n"
  .ascii "aw 0x90000100 7 4\n"
  .ascii "aw 0x90000180 7 4\n"
  .ascii "axi_window 0x90001000 0x200 prefix\n"
  .ascii "aw 0x90001000 7 4\n"
  .ascii "aw 0x90001080 7 4\n"
  .ascii "aw 0x90001100 7 4\n"
  .ascii "aw 0x90001180 7 4\n"
