TCM_TEST_DIR := build/test-tcm
TCM_TEST_SEEDS := 1 2 3
TCM_TEST_SRC := rtl/pkg/aly_pkg.sv \
  rtl/mem/aly_secded_enc.sv \
  rtl/mem/aly_secded_dec.sv \
  rtl/lib/aly_ram_2048x72.sv \
  rtl/lib/aly_fifo.sv \
  dv/models/fakeram7_2048x39.sv \
  rtl/mem/aly_tcm_bank.sv \
  rtl/mem/aly_tcm_sub_pkg.sv \
  rtl/mem/aly_tcm_sub_rd.sv \
  rtl/mem/aly_tcm_sub_wr.sv \
  rtl/mem/aly_tcm_sub.sv \
  rtl/mem/aly_tcm.sv \
  dv/unit/tcm/tb_tcm.sv
UNIT_VFLAGS ?=
UNIT_JOBS ?= $(shell nproc)
UNIT_TESTS += test-tcm

# random initial state in every flop and RAM bit, so nothing may rely on initial values
.PHONY: test-tcm
test-tcm:
	verilator --cc --exe --build --assert -j $(UNIT_JOBS) \
	  --x-assign unique --x-initial unique +define+ALY_ERR_INJECT \
	  $(UNIT_VFLAGS) -Mdir $(TCM_TEST_DIR) --top-module tb_tcm \
	  $(TCM_TEST_SRC) dv/unit/tcm/tb_tcm.cpp -o tb_tcm
	@set -e; for seed in $(TCM_TEST_SEEDS); do \
	  $(TCM_TEST_DIR)/tb_tcm +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2; \
	done
