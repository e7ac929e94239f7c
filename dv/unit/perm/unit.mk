PERM_TEST_DIR := build/test-perm
PERM_TEST_SRC := rtl/pkg/aly_pkg.sv \
  rtl/core/aly_perm_pkg.sv \
  rtl/core/aly_fpu_pkg.sv \
  rtl/core/aly_fpu_norm.sv \
  rtl/core/aly_fpu_red.sv \
  rtl/lib/aly_fifo.sv \
  rtl/core/aly_perm_xbar.sv \
  rtl/core/aly_perm_compress.sv \
  rtl/core/aly_perm_red.sv \
  rtl/core/aly_perm_fsum.sv \
  rtl/core/aly_perm_mask.sv \
  rtl/core/aly_perm.sv \
  dv/unit/perm/tb_perm_top.sv
PERM_TEST_CPP := dv/unit/perm/tb_perm.cpp dv/model/aly_softfp.cc
PERM_SEEDS ?= 1 2 3
UNIT_VFLAGS ?=
JOBS ?= $(shell nproc)

UNIT_TESTS += test-perm

# built twice: with the FP reductions on the FPU's reduction adder, and without them, where
# FP reductions end as illegal
.PHONY: test-perm
test-perm:
	for fp in 1 0; do \
	  mkdir -p $(PERM_TEST_DIR)/fp$$fp && \
	  verilator --cc --exe --build --assert -j $(JOBS) -Wno-fatal \
	    $(UNIT_VFLAGS) -Mdir $(PERM_TEST_DIR)/fp$$fp --top-module tb_perm_top -GFP_RED=$$fp \
	    -CFLAGS "-O1 -std=c++17 -DTB_FP_RED=$$fp -I$(abspath dv/model)" \
	    $(PERM_TEST_SRC) $(PERM_TEST_CPP) -o tb_perm || exit 1; \
	done
	for fp in 1 0; do \
	  for seed in $(PERM_SEEDS); do \
	    $(PERM_TEST_DIR)/fp$$fp/tb_perm +seed=$$seed || exit 1; \
	  done; \
	done
