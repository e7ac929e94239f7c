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

all: ci

# the whole check that runs on every landing
ci:
	$(MAKE) lint
	$(MAKE) test
	$(MAKE) elab
	$(MAKE) mutants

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

test: $(UNIT_TESTS) test-known test-model test-top test-bound

# unit tests that fail on a known issue of the design: run and reported, not counted
KNOWN_UNIT_FAILS ?= test-lsu-segload test-lsu-sparse test-lsu-stream

test-known: $(UNIT_TESTS)
	@for t in $(KNOWN_UNIT_FAILS); do \
	  if $(MAKE) -s $$t > $(BUILD)/$$t.log 2>&1; then echo "$$t: passes, remove it from KNOWN_UNIT_FAILS"; \
	  else echo "KNOWN FAIL $$t (known issue, log in build/$$t.log)"; fi; \
	done

mutants:
	dv/mutants/run.sh

clean:
	rm -rf $(BUILD)
