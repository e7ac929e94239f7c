PERM_TEST_DIR := build/test-perm
PERM_TEST_SRC := rtl/pkg/aly_pkg.sv \
  rtl/core/aly_perm_pkg.sv \
  rtl/core/aly_fpu_pkg.sv \
  rtl/core/aly_fpu_norm.sv \
  rtl/core/aly_fpu_red.sv \
  rtl/lib/aly_fifo.sv \
  rtl/core/aly_perm_xbar.sv \
  rtl/core/aly_perm_compress.sv \
  rtl/core/aly_perm_combine.sv \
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

.PHONY: test-perm
test-perm:
	@mkdir -p $(PERM_TEST_DIR)
	verilator --cc --exe --build --assert -j $(JOBS) -Wno-fatal \
	  $(UNIT_VFLAGS) -Mdir $(PERM_TEST_DIR) --top-module tb_perm_top \
	  -CFLAGS "-O1 -std=c++17 -I$(abspath dv/model)" \
	  $(PERM_TEST_SRC) $(PERM_TEST_CPP) -o tb_perm
	for seed in $(PERM_SEEDS); do \
	  $(PERM_TEST_DIR)/tb_perm +seed=$$seed || exit 1; \
	done
