# top-level testbench: make test-top, make spike-check

TB_DIR := dv/tb
TB_BUILD := build/test-top
TB_CASES := dv/tests/cases
TB_GEN := dv/gen/aly_gen.py
TB_LD := dv/gen/aly.ld
TB_BIN := $(TB_BUILD)/obj/Valy_vpu

VERILATOR ?= verilator
RISCV_CC ?= riscv64-unknown-elf-gcc
SPIKE ?= spike
TB_JOBS ?= $(shell nproc)
TB_CLASSES ?= int,fixed,mask,mem,vtype,vstart,illegal,misalign,pmp,ecc,mul,fp,perm,stride,seg,fof,idx,axi,axierr

TB_RTL_LIST := $(wildcard rtl/aly_vpu.f)
TB_RTL := $(if $(TB_RTL_LIST),-f $(TB_RTL_LIST) $(wildcard dv/models/*.sv),rtl/pkg/aly_pkg.sv rtl/core/aly_vpu.sv)
TB_MODEL ?= $(if $(wildcard dv/model/*.cc),1,0)
TB_MODEL_SRCS := $(if $(filter 1,$(TB_MODEL)),$(wildcard dv/model/*.cc))
TB_MODEL_FLAG := $(if $(TB_MODEL_SRCS),,-DALY_NO_MODEL)
TB_SRCS := $(wildcard $(TB_DIR)/*.cc)
TB_SV := $(wildcard $(TB_DIR)/*.sv)

TB_VFLAGS := --cc --exe --build -j 0 -O2 --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style +define+ALY_ERR_INJECT --top-module aly_vpu \
	-CFLAGS "-std=c++17 -frounding-math $(TB_MODEL_FLAG)" -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2"

.PHONY: test-top test-top-build spike-check

$(TB_BUILD)/model-$(TB_MODEL):
	@mkdir -p $(TB_BUILD) && rm -rf $(TB_BUILD)/model-* $(TB_BUILD)/obj && touch $@

$(TB_BIN): $(TB_BUILD)/model-$(TB_MODEL) $(TB_SRCS) $(wildcard $(TB_DIR)/*.h) $(TB_MODEL_SRCS) $(wildcard rtl/*/*.sv dv/models/*.sv) $(TB_RTL_LIST) $(TB_SV)
	@mkdir -p $(TB_BUILD)
	$(VERILATOR) $(TB_VFLAGS) -Mdir $(TB_BUILD)/obj $(TB_RTL) $(TB_SV) $(abspath $(TB_SRCS) $(TB_MODEL_SRCS)) \
		> $(TB_BUILD)/build.log 2>&1 || (tail -40 $(TB_BUILD)/build.log; exit 1)

test-top-build: $(TB_BIN)

test-top: $(TB_BIN)
	python3 $(TB_DIR)/run_top.py --bin $(TB_BIN) --build $(TB_BUILD) --cases $(TB_CASES) --gen $(TB_GEN) \
		--ld $(TB_LD) --cc $(RISCV_CC) --classes "$(TB_CLASSES)" --jobs $(TB_JOBS) \
		--known dv/tests/known_failures.txt

spike-check: $(TB_BIN)
	python3 $(TB_DIR)/run_top.py --bin $(TB_BIN) --build $(TB_BUILD)/spike --cases $(TB_CASES) --gen $(TB_GEN) \
		--ld $(TB_LD) --cc $(RISCV_CC) --classes "$(TB_CLASSES)" --jobs $(TB_JOBS) --spike $(SPIKE)

-include dv/tb/bound.mk

-include dv/tb/matvec.mk
