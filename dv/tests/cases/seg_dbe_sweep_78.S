# classes: int,mem,ecc,seg,mask
# spike: no
# seven- and eight-field segment loads at EEW 8 to 64 with a double-bit error on the word that starts
# at each field of one segment, in the first or the second segment group, resumed from vstart once the
# handler clears the error, and again with that segment masked off by a mask written just before it
#include "tb.inc"
#include "seg_dbe_sweep.inc"
  tb_start
  seg_fill
  seg_fields 7, 8
  seg_fields 7, 16
  seg_fields 7, 32
  seg_fields 7, 64
  seg_fields 8, 8
  seg_fields 8, 16
  seg_fields 8, 32
  seg_fields 8, 64
  tb_finish
  tb_handler
  seg_tables
