# top-level testbench: make test-top, make spike-check; TB_ONLY=regex runs the matching programs alone

TB_DIR := dv/tb
TB_BUILD := build/test-top
TB_CASES := dv/tests/cases
TB_GEN := dv/gen/aly_gen.py
TB_LD := dv/gen/aly.ld

VERILATOR ?= verilator
RISCV_CC ?= riscv64-unknown-elf-gcc
SPIKE ?= spike
TB_JOBS ?= $(shell nproc)
TB_CLASSES ?= int,fixed,mask,mem,vtype,vstart,illegal,misalign,pmp,ecc,mul,fp,perm,stride,seg,fof,idx,axi,axierr,burst,bursterr,burstodd

TB_RTL := -f rtl/aly_vpu.f $(wildcard dv/models/*.sv)
TB_MODEL_SRCS := $(wildcard dv/model/*.cc)
TB_SRCS := $(wildcard $(TB_DIR)/*.cc)
TB_SV := $(wildcard $(TB_DIR)/*.sv)
TB_BIN_DEPS := $(TB_SRCS) $(wildcard $(TB_DIR)/*.h) $(TB_MODEL_SRCS) $(wildcard dv/model/*.h) \
	$(wildcard rtl/*/*.sv dv/models/*.sv) rtl/aly_vpu.f $(TB_SV)

ifeq ($(TB_MODEL_SRCS),)
$(error the reference model sources in dv/model are missing)
endif

TB_VFLAGS := --cc --exe --build -O2 --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style +define+ALY_ERR_INJECT --top-module aly_vpu \
	-CFLAGS "-std=c++17 -frounding-math"

# the same harness built by the simulator; the top-level programs of make test run on it
TB_SIM_BIN := $(TB_BUILD)/sim/Valy_vpu
TB_TOP_BIN ?= $(TB_SIM_BIN)

.PHONY: test-top test-top-build spike-check

$(TB_SIM_BIN): $(TB_BIN_DEPS)
	@mkdir -p $(dir $@)
	$(SIM_VERILATE) $(TB_VFLAGS) -j $(TB_JOBS) -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" -Mdir $(dir $@) $(TB_RTL) $(TB_SV) $(abspath $(TB_SRCS) $(TB_MODEL_SRCS)) \
		> $(TB_BUILD)/sim-build.log 2>&1 || (tail -40 $(TB_BUILD)/sim-build.log; exit 1)

test-top-build: $(TB_TOP_BIN)

test-top: $(TB_TOP_BIN)
	python3 $(TB_DIR)/run_top.py --bin $(TB_TOP_BIN) --build $(TB_BUILD) --cases $(TB_CASES) --gen $(TB_GEN) \
		--ld $(TB_LD) --cc $(RISCV_CC) --classes "$(TB_CLASSES)" --jobs $(TB_JOBS) \
		--known dv/tests/known_failures.txt --results $(TB_BUILD)/results.txt $(if $(TB_ONLY),--only '$(TB_ONLY)')

spike-check: $(TB_TOP_BIN)
	python3 $(TB_DIR)/run_top.py --bin $(TB_TOP_BIN) --build $(TB_BUILD)/spike --cases $(TB_CASES) --gen $(TB_GEN) \
		--ld $(TB_LD) --cc $(RISCV_CC) --classes "$(TB_CLASSES)" --jobs $(TB_JOBS) --spike $(SPIKE)

-include dv/tb/bound.mk

-include dv/tb/matvec.mk

-include dv/tb/axi.mk
