# classes: int,mem,axi,axierr
# Posted unit-stride store of four 8-beat bursts (vse16.v, vl = 256) with AWREADY and WREADY always high and
# every B 6 cycles after the last beat, so the failing burst's SLVERR arrives while later bursts are being
# offered. Every burst offered before the error is sent whole with its data, and no later one is sent: the
# bursts sent after the failing one are a prefix of the rest, each with all 8 beats strobed and its elements
# in memory, the others leave memory untouched, and FLOG_WRITTEN counts the active elements of the failing
# burst and of those sent. The first pass fails burst 0 with every element active, the second fails burst 1
# with the odd elements masked off
#include "posted_tear.inc"
  .section .tbcfg
  .ascii "stalls 1 1\n"
  .ascii "axi_fault_latency\n"
  .ascii "latency 6 6\n"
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
