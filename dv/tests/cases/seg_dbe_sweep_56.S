# classes: int,mem,ecc,seg,mask
# spike: no
# five- and six-field segment loads at EEW 8 to 64 with a double-bit error on the word that starts
# at each field of one segment, in the first or the second segment group, resumed from vstart once the
# handler clears the error. The base is moved so that the bad word starts exactly at that field, and
# the same access runs again with that segment masked off by a mask written just before it
#include "tb.inc"
#include "seg_dbe_sweep.inc"
  tb_start
  seg_fill
  seg_fields 5, 8
  seg_fields 5, 16
  seg_fields 5, 32
  seg_fields 5, 64
  seg_fields 6, 8
  seg_fields 6, 16
  seg_fields 6, 32
  seg_fields 6, 64
  tb_finish
  tb_handler
  seg_tables
