# Alytus-VPU build and test entry points

REPO := $(abspath .)
BUILD := $(REPO)/build
RTL_F := rtl/aly_vpu.f
MACRO_MODELS := dv/models/fakeram7_2048x39.sv
TOP := aly_vpu
VERILATOR ?= verilator
SLANG ?= slang
JOBS ?= $(shell nproc)

# Verilator creates only the last folder of -Mdir
$(shell mkdir -p $(BUILD))

.PHONY: all ci lint lint-verilator lint-slang test test-known elab synth pnr model mutants mutants-draw clean

# steps of make ci
CI_STEPS := lint test elab coverage formal mutants

all: ci

# the whole check that runs on every landing. The steps run side by side on CI_CORES cores: the unit
# testbenches are built once, with coverage counters, the coverage harness is built while the tests
# run, and the coverage step then runs the top-level programs on it. Each step prints its time
CI_CORES ?= $(shell nproc)
CI_HALF := $(shell echo $$(( ($(CI_CORES) + 1) / 2 )))
CI_SETTINGS = JOBS=2 TB_JOBS=$(CI_HALF) COV_UNIT_JOBS=$(CI_HALF) COV_TOP_JOBS=$(CI_HALF) COV_RUN_JOBS=$(CI_CORES) \
	FORMAL_JOBS=$(CI_HALF) MUTANT_JOBS=$(CI_HALF) COVERAGE=1

ci:
	@begin=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j $(CI_CORES) --output-sync=target $(CI_STEPS:%=ci-%); status=$$?; \
	echo "ci: $$(if [ $$status -eq 0 ]; then echo all steps passed; else echo failed; fi) in $$(( $$(date +%s) - begin )) s"; \
	echo "tests: $$(cat $(TB_BUILD)/results.txt $(COV_UNIT_RESULTS) 2>/dev/null | grep -c '^PASS') passed," \
	  "$$(cat $(TB_BUILD)/results.txt $(COV_UNIT_RESULTS) 2>/dev/null | grep -c '^FAIL') failed"; \
	exit $$status

# one step of make ci with its time: $(call ci_step,name,make arguments)
ci_step = start=$$(date +%s); \
	if $(MAKE) --no-print-directory $(2) $(CI_SETTINGS); then echo "ci: $(1) passed in $$(( $$(date +%s) - start )) s"; \
	else echo "ci: $(1) failed after $$(( $$(date +%s) - start )) s"; exit 1; fi

.PHONY: $(CI_STEPS:%=ci-%) ci-coverage-harness ci-coverage-top
ci-lint ci-elab ci-formal ci-mutants:
	@$(call ci_step,$(@:ci-%=%),$(@:ci-%=%))
ci-test:
	@$(call ci_step,test,-j $(CI_HALF) test)
ci-coverage-harness:
	@$(call ci_step,coverage harness build,$(COV_TOP_BIN))
ci-coverage-top: ci-coverage-harness
	@$(call ci_step,coverage programs,coverage-top)
ci-coverage: ci-test ci-coverage-top
	@$(call ci_step,coverage,coverage)

lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -f $(RTL_F) $(MACRO_MODELS) rtl/lint/verilator.vlt

lint-slang:
	$(SLANG) --top $(TOP) -f $(RTL_F) $(MACRO_MODELS) -Wextra --error-limit 50

UNIT_TESTS :=
include $(wildcard dv/unit/*/unit.mk)
-include dv/model/model.mk
-include dv/tb/tb.mk
-include mk/model.mk
-include mk/formal.mk
-include mk/regress.mk
-include mk/stream.mk
include tools/tools.mk
include mk/coverage.mk

# with COVERAGE=1 the unit tests run on their coverage builds, which make coverage then reads
TEST_UNITS := $(if $(filter 1,$(COVERAGE)),coverage-units,$(UNIT_TESTS))

test: $(TEST_UNITS) test-known test-model test-top test-bound

# unit tests that fail on a known issue of the design: run and reported, not counted
KNOWN_UNIT_FAILS ?=

test-known: $(TEST_UNITS)
	@for t in $(KNOWN_UNIT_FAILS); do \
	  if $(MAKE) -s $$t > $(BUILD)/$$t.log 2>&1; then echo "$$t: passes, remove it from KNOWN_UNIT_FAILS"; \
	  else echo "KNOWN FAIL $$t (known issue, log in build/$$t.log)"; fi; \
	done

mutants:
	SIM_VERILATE="$(SIM_VERILATE)" MUTANT_JOBS="$(MUTANT_JOBS)" dv/mutants/run.sh

clean:
	rm -rf $(BUILD)
