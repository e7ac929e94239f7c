VRF_TEST_DIR := build/test-vrf
VRF_TEST_SEEDS ?= 1 2 3 4
VRF_TEST_SRC := rtl/pkg/aly_pkg.sv \
  rtl/core/aly_vrf_lane.sv \
  rtl/core/aly_vrf.sv \
  dv/unit/vrf/tb_vrf.sv
UNIT_VFLAGS ?=
JOBS ?= $(shell nproc)

UNIT_TESTS += test-vrf

.PHONY: test-vrf
test-vrf:
	verilator --binary --timing --assert -j $(JOBS) \
	  --x-assign unique --x-initial unique \
	  $(UNIT_VFLAGS) -Mdir $(VRF_TEST_DIR) --top-module tb_vrf \
	  $(VRF_TEST_SRC) -o tb_vrf
	@set -e; for seed in $(VRF_TEST_SEEDS); do \
	  $(VRF_TEST_DIR)/tb_vrf +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2; \
	done
