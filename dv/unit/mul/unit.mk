MUL_TEST_DIR := build/test-mul
MUL_TEST_SRC := rtl/pkg/aly_pkg.sv \
  rtl/core/aly_window_pkg.sv \
  rtl/core/aly_mul_tree.sv \
  rtl/core/aly_div.sv \
  rtl/core/aly_mul.sv \
  rtl/core/aly_mul_cluster.sv \
  dv/unit/mul/tb_mul_top.sv
UNIT_VFLAGS ?=

UNIT_TESTS += test-mul

.PHONY: test-mul
test-mul:
	verilator --cc --exe --build --assert -j 0 \
	  $(UNIT_VFLAGS) -Mdir $(MUL_TEST_DIR) --top-module tb_mul_top \
	  $(MUL_TEST_SRC) dv/unit/mul/tb_mul.cpp -o tb_mul
	$(MUL_TEST_DIR)/tb_mul
