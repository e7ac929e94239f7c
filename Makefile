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

.PHONY: all ci lint lint-verilator lint-slang test elab synth pnr model mutants mutants-draw clean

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
include tools/tools.mk

test: $(UNIT_TESTS) test-model test-top

mutants:
	dv/mutants/run.sh

clean:
	rm -rf $(BUILD)
