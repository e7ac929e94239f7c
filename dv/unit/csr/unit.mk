CSR_BUILD := build/test-csr
CSR_SOURCES := \
  rtl/pkg/aly_pkg.sv \
  rtl/mem/aly_csr.sv \
  dv/unit/csr/tb_csr.vlt \
  dv/unit/csr/tb_csr.sv
CSR_TESTS := reset_values access_types unmapped error_events interrupts fault_log \
  worst_case_latency fault_latency performance_counters counter_carry back_to_back reset_first_cycle random
CSR_VFLAGS := --binary --timing --assert --timescale 1ns/1ps -j 0 -O2 \
  --x-assign unique --x-initial unique --top-module tb_csr

UNIT_TESTS += test-csr

# each test runs in its own process, so a design assertion stops only that test
.PHONY: test-csr
test-csr: $(CSR_BUILD)/Vtb_csr
	@passed=0; failed=0; \
	for name in $(CSR_TESTS); do \
	  log=$(CSR_BUILD)/$$name.log; \
	  $(CSR_BUILD)/Vtb_csr +test=$$name +verilator+seed+1 +verilator+rand+reset+2 > $$log 2>&1; \
	  grep -v -e '^- ' -e ' passed, ' $$log; \
	  counts=$$(sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed$$/\1 \2/p' $$log); \
	  if [ -z "$$counts" ]; then \
	    echo "FAIL $$name (simulation stopped, see $$log)"; failed=$$((failed + 1)); \
	  else \
	    set -- $$counts; passed=$$((passed + $$1)); failed=$$((failed + $$2)); \
	  fi; \
	done; \
	echo "test-csr: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

$(CSR_BUILD)/Vtb_csr: $(CSR_SOURCES) dv/unit/csr/unit.mk
	@mkdir -p $(CSR_BUILD)
	verilator $(CSR_VFLAGS) -Mdir $(CSR_BUILD) -o Vtb_csr $(CSR_SOURCES) \
	  > $(CSR_BUILD)/build.log 2>&1 || (cat $(CSR_BUILD)/build.log; exit 1)

# counter saturation and the 64-bit carry need 2^32 cycles, about half an hour, so this
# target stays out of the regular test run
CSR_LONG_BUILD := build/test-csr-long

.PHONY: test-csr-long
test-csr-long: $(CSR_LONG_BUILD)/Vtb_csr_long
	$(CSR_LONG_BUILD)/Vtb_csr_long

$(CSR_LONG_BUILD)/Vtb_csr_long: rtl/pkg/aly_pkg.sv rtl/mem/aly_csr.sv dv/unit/csr/tb_csr_long.cpp \
  dv/unit/csr/unit.mk
	@mkdir -p $(CSR_LONG_BUILD)
	verilator --cc --exe --build -j 0 -O3 --x-assign fast --x-initial fast --top-module aly_csr \
	  -Mdir $(CSR_LONG_BUILD) -o Vtb_csr_long -CFLAGS -O3 rtl/pkg/aly_pkg.sv rtl/mem/aly_csr.sv \
	  $(abspath dv/unit/csr/tb_csr_long.cpp) > $(CSR_LONG_BUILD)/build.log 2>&1 || \
	  (cat $(CSR_LONG_BUILD)/build.log; exit 1)
