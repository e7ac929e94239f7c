#include "prologue.h"
  ALY_START
  li a1, 8
  vsetvli t1, a1, e32, m1, ta, mu
  fsrmi 5
  vfsgnj.vv v1, v2, v3
  vmfeq.vv v1, v2, v3
  vfclass.v v1, v2
  vfmv.v.f v1, f1
  vfmerge.vfm v1, v2, f1, v0
  vfmv.f.s f2, v2
  vfmv.s.f v1, f1
  vfslide1up.vf v1, v2, f1
  vfmin.vv v1, v2, v3
  fsrmi 0
  vsetvli t1, a1, e16, m1, ta, mu
  vfmv.f.s f2, v2
  ALY_END
