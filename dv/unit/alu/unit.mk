ALU_TEST_DIR := build/test-alu
ALU_TEST_SRC := rtl/pkg/aly_pkg.sv \
  rtl/core/aly_alu_pkg.sv \
  rtl/core/aly_alu_adder.sv \
  rtl/core/aly_alu_incr.sv \
  rtl/core/aly_alu_shifter.sv \
  rtl/core/aly_alu.sv \
  rtl/core/aly_alu_cluster.sv \
  dv/unit/alu/tb_alu_top.sv
UNIT_VFLAGS ?=
JOBS ?= $(shell nproc)

UNIT_TESTS += test-alu

.PHONY: test-alu
test-alu:
	verilator --cc --exe --build --assert -j $(JOBS) \
	  $(UNIT_VFLAGS) -Mdir $(ALU_TEST_DIR) --top-module tb_alu_top \
	  $(ALU_TEST_SRC) dv/unit/alu/tb_alu.cpp -o tb_alu
	$(ALU_TEST_DIR)/tb_alu
