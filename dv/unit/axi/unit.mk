AXI_BUILD := build/test-axi
AXI_SOURCES := \
  rtl/pkg/aly_pkg.sv \
  rtl/mem/aly_axi.sv \
  dv/unit/axi/tb_axi.sv
AXI_TESTS := basic random error_responses coincident_errors eight_in_flight read_timeout \
  read_timeout_behind read_timeout_mid_burst write_timeout_b write_timeout_posted \
  write_awready_held write_wready_behind write_b_held write_serial write_b_restarts \
  write_aw_after_b early_b_drift early_b_stall write_stuck_wready write_stuck_wready_long \
  abort_long_write arready_stuck awready_stuck abort abort_keep_data \
  hang_until_reset reset_under_traffic quarantine_exit_owed_w timeout_tie random_hang
AXI_VFLAGS := --binary --timing --assert --timescale 1ns/1ps -j 0 -O2 \
  --x-assign unique --x-initial unique --top-module tb_axi

UNIT_TESTS += test-axi

# each test runs in its own process, so a design assertion stops only that test
.PHONY: test-axi
test-axi: $(AXI_BUILD)/Vtb_axi
	@passed=0; failed=0; \
	for name in $(AXI_TESTS); do \
	  log=$(AXI_BUILD)/$$name.log; \
	  $(AXI_BUILD)/Vtb_axi +test=$$name +verilator+seed+1 +verilator+rand+reset+2 > $$log 2>&1; \
	  grep -v -e '^- ' -e ' passed, ' $$log; \
	  counts=$$(sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed$$/\1 \2/p' $$log); \
	  if [ -z "$$counts" ]; then \
	    echo "FAIL $$name (simulation stopped, see $$log)"; failed=$$((failed + 1)); \
	  else \
	    set -- $$counts; passed=$$((passed + $$1)); failed=$$((failed + $$2)); \
	  fi; \
	done; \
	echo "test-axi: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

$(AXI_BUILD)/Vtb_axi: $(AXI_SOURCES) dv/unit/axi/unit.mk
	@mkdir -p $(AXI_BUILD)
	verilator $(AXI_VFLAGS) -Mdir $(AXI_BUILD) -o Vtb_axi $(AXI_SOURCES) \
	  > $(AXI_BUILD)/build.log 2>&1 || (cat $(AXI_BUILD)/build.log; exit 1)
