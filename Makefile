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

# steps of make ci, in order; each one's time is printed. make mutants is not a step: ten rows
# drawn in the rewritten store release and hold logic have no result yet (see the README)
CI_STEPS := lint test elab coverage formal

all: ci

# the whole check that runs on every landing; the unit testbenches are built once, with coverage
# counters, and the coverage harness is built while the tests run
ci:
	@begin=$$(date +%s); \
	for step in $(CI_STEPS); do \
	  start=$$(date +%s); \
	  case $$step in \
	    test) $(MAKE) -j 3 --output-sync=target test $(COV_TOP_BIN) COVERAGE=1 ;; \
	    *) $(MAKE) $$step ;; \
	  esac || { echo "ci: $$step failed after $$(( $$(date +%s) - start )) s"; exit 1; }; \
	  echo "ci: $$step passed in $$(( $$(date +%s) - start )) s"; \
	done; \
	echo "ci: all steps passed in $$(( $$(date +%s) - begin )) s"
	@echo "tests: $$(cat $(TB_BUILD)/results.txt $(COV_UNIT_RESULTS) | grep -c '^PASS') passed, $$(cat $(TB_BUILD)/results.txt $(COV_UNIT_RESULTS) | grep -c '^FAIL') failed"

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
	SIM_VERILATE="$(SIM_VERILATE)" dv/mutants/run.sh

clean:
	rm -rf $(BUILD)
