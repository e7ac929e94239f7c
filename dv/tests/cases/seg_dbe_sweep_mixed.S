# classes: int,mem,ecc,seg,mask
# spike: no
# five- to eight-field segment loads whose EEW differs from SEW (fractional and whole field groups),
# with a double-bit error on the word that starts at each field of one segment, resumed from vstart
# once the handler clears the error, and again with that segment masked off
#include "tb.inc"
#include "seg_dbe_sweep.inc"
  tb_start
  seg_fill
  seg_fields 5, 8, 64, m1, 8
  seg_fields 6, 16, 32, m1, 16
  seg_fields 7, 64, 32, mf2, 8
  seg_fields 8, 32, 64, m1, 8
  seg_fields 5, 64, 16, mf4, 8
  tb_finish
  tb_handler
  seg_tables
