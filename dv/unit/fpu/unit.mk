FPU_TEST_DIR := build/test-fpu
FPU_TEST_SRC := rtl/pkg/aly_pkg.sv \
  rtl/core/aly_window_pkg.sv \
  rtl/core/aly_fpu_pkg.sv \
  rtl/core/aly_perm_pkg.sv \
  rtl/core/aly_mul_tree.sv \
  rtl/core/aly_fpu_rec7_table.sv \
  rtl/core/aly_fpu_norm.sv \
  rtl/core/aly_fpu_fma.sv \
  rtl/core/aly_fpu_cvt.sv \
  rtl/core/aly_fpu_misc.sv \
  rtl/core/aly_fpu_divsqrt.sv \
  rtl/core/aly_fpu_red.sv \
  rtl/core/aly_fpu.sv \
  rtl/core/aly_fpu_cluster.sv \
  dv/unit/fpu/tb_fpu_top.sv
FMA_TEST_SRC := rtl/pkg/aly_pkg.sv \
  rtl/core/aly_fpu_pkg.sv \
  rtl/core/aly_mul_tree.sv \
  rtl/core/aly_fpu_norm.sv \
  rtl/core/aly_fpu_fma.sv \
  dv/unit/fpu/tb_fma_top.sv
UNIT_VFLAGS ?=
FPU_JOBS ?= $(or $(JOBS),2)

UNIT_TESTS += test-fpu

.PHONY: test-fpu
test-fpu:
	verilator --cc --exe --build --assert -j $(FPU_JOBS) -O3 \
	  $(UNIT_VFLAGS) -Mdir $(FPU_TEST_DIR) --top-module tb_fpu_top \
	  -CFLAGS -I$(CURDIR)/dv/model \
	  $(FPU_TEST_SRC) dv/unit/fpu/tb_fpu.cpp $(CURDIR)/dv/model/aly_softfp.cc -o tb_fpu
	verilator --cc --exe --build --assert -j $(FPU_JOBS) -O3 \
	  $(UNIT_VFLAGS) -Mdir $(FPU_TEST_DIR)/fma --top-module tb_fma_top \
	  -CFLAGS -I$(CURDIR)/dv/model \
	  $(FMA_TEST_SRC) dv/unit/fpu/tb_fma.cpp $(CURDIR)/dv/model/aly_softfp.cc -o tb_fma
	$(FPU_TEST_DIR)/fma/tb_fma
	$(FPU_TEST_DIR)/tb_fpu
