# line and branch coverage of the RTL over the unit testbenches and the top-level programs

COV_BUILD := $(BUILD)/coverage
COV_DATA := $(COV_BUILD)/data
COV_DIR := dv/coverage
COV_HOOK := $(COV_DIR)/aly_coverage_hook.sv $(COV_DIR)/aly_vpu_cover.sv $(COV_DIR)/aly_coverage_bind.sv \
	$(abspath $(COV_DIR)/aly_coverage_hook.cc)
COV_VFLAGS := --coverage-line --coverage-user $(COV_HOOK) -CFLAGS -DALY_COVERAGE_DIR=\\\"$(COV_DATA)\\\"
COV_UNIT_STAMP := $(COV_BUILD)/units.stamp
COV_TOP_BIN := $(COV_BUILD)/top/obj/Valy_vpu
COV_TOP_RESULTS := $(COV_BUILD)/top/results.txt
COV_UNIT_RESULTS := $(COV_BUILD)/units.txt

.PHONY: coverage coverage-units coverage-top coverage-record

# with COVERAGE=1 the unit testbenches build with coverage counters into folders of their own
ifeq ($(COVERAGE),1)
ALU_TEST_DIR := $(COV_BUILD)/alu
AXI_BUILD := $(COV_BUILD)/axi
BANKQ_BUILD := $(COV_BUILD)/bankq
CSR_BUILD := $(COV_BUILD)/csr
DISPATCH_BUILD := $(COV_BUILD)/dispatch
FPU_TEST_DIR := $(COV_BUILD)/fpu
LSU_BUILD := $(COV_BUILD)/lsu
MUL_TEST_DIR := $(COV_BUILD)/mul
PERM_TEST_DIR := $(COV_BUILD)/perm
TCM_TEST_DIR := $(COV_BUILD)/tcm
VRF_TEST_DIR := $(COV_BUILD)/vrf
WINDOW_BUILD := $(COV_BUILD)/window
UNIT_VFLAGS += $(COV_VFLAGS) --output-groups 0 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
UNIT_JOBS := $(JOBS)
AXI_VFLAGS := $(subst -j 0,-j $(JOBS),$(AXI_VFLAGS)) $(COV_VFLAGS)
CSR_VFLAGS := $(subst -j 0,-j $(JOBS),$(CSR_VFLAGS)) $(COV_VFLAGS)
WINDOW_VFLAGS := $(subst -j 0,-j $(JOBS),$(WINDOW_VFLAGS)) $(COV_VFLAGS)
BANKQ_VERILATOR := $(VERILATOR) $(COV_VFLAGS)
LSU_VERILATOR := $(VERILATOR) $(COV_VFLAGS)
test-dispatch: VERILATOR := $(VERILATOR) $(COV_VFLAGS)
endif

# every unit test passes with counters on; each run leaves one data file. The longest builds start first,
# and each unit's build takes JOBS jobs of its own rather than tokens of a make jobserver. The counting
# builds compile file by file at -O1: the FPU testbench is 67 MB of C++, and as the two files per build job
# that Verilator writes by default it took over an hour at -Os
COV_UNIT_JOBS ?= 4
COV_UNIT_FIRST := test-fpu test-perm test-alu test-lsu
COV_UNIT_ORDER := $(filter $(UNIT_TESTS),$(COV_UNIT_FIRST)) $(filter-out $(COV_UNIT_FIRST),$(UNIT_TESTS))

$(COV_UNIT_STAMP): $(wildcard rtl/*/*.sv rtl/*.f dv/unit/*/* dv/models/*.sv dv/model/*.cc dv/model/*.h) $(COV_HOOK)
	@mkdir -p $(COV_DATA)
	rm -f $(COV_DATA)/tb_*.dat $@
	@printf '%s\n' $(COV_UNIT_ORDER) | xargs -P $(COV_UNIT_JOBS) -I UNIT sh -c \
	  'start=$$(date +%s); if MAKEFLAGS= $(MAKE) -s COVERAGE=1 JOBS=$(JOBS) UNIT > $(COV_BUILD)/UNIT.log 2>&1; \
	   then verdict=PASS; else verdict=FAIL; fi; \
	   echo "$$verdict UNIT $$(( $$(date +%s) - start )) s"' | sort -k 2 > $(COV_UNIT_RESULTS)
	@rm -f coverage.dat
	@cat $(COV_UNIT_RESULTS)
	@for unit in $$(awk '$$1 == "FAIL" {print $$2}' $(COV_UNIT_RESULTS)); do \
	  echo "$$unit failed, log in $(COV_BUILD)/$$unit.log:"; tail -20 $(COV_BUILD)/$$unit.log; done
	@if grep -q '^FAIL' $(COV_UNIT_RESULTS) || [ $$(grep -c '^PASS' $(COV_UNIT_RESULTS)) -ne $(words $(UNIT_TESTS)) ]; \
	  then exit 1; fi
	touch $@

coverage-units: $(COV_UNIT_STAMP)

# the counting build of the top-level harness keeps the RTL's loops as loops. Unrolled, with a counter in every
# copy of the body, they gave 450 MB of C++ (25 CPU-minutes at -O0, and then 100 cycles a second); as loops it is
# 57 MB, 7 CPU-minutes at -O1 and 1,000 cycles a second. Verilator would also merge the files into one per build
# job, so each file is compiled on its own, and it leaves out its own -j under a make jobserver, so the build is
# kept out of it
COV_TOP_JOBS ?= $(TB_JOBS)
COV_RUN_JOBS ?= $(TB_JOBS)
COV_TOP_VFLAGS ?= --unroll-count 8 --unroll-stmts 1000 --output-groups 0
COV_TOP_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

$(COV_TOP_BIN): $(TB_BIN_DEPS) $(COV_HOOK)
	@mkdir -p $(dir $@)
	MAKEFLAGS= $(VERILATOR) $(TB_VFLAGS) -j $(COV_TOP_JOBS) $(COV_TOP_VFLAGS) -MAKEFLAGS "$(COV_TOP_OPT)" $(COV_VFLAGS) -Mdir $(dir $@) \
		$(TB_RTL) $(TB_SV) \
		$(abspath $(TB_SRCS) $(TB_MODEL_SRCS)) > $(COV_BUILD)/top/build.log 2>&1 || (tail -40 $(COV_BUILD)/top/build.log; exit 1)

# the top-level programs of make test on the counting build; they run again only when the harness or a
# program changes
$(COV_TOP_RESULTS): $(COV_TOP_BIN) $(wildcard $(TB_CASES)/* $(TB_DIR)/run_top.py dv/gen/*.py) $(TB_LD) dv/tests/known_failures.txt
	@mkdir -p $(COV_DATA)
	rm -f $(COV_DATA)/aly_vpu*.dat $@
	python3 $(TB_DIR)/run_top.py --bin $(COV_TOP_BIN) --build $(COV_BUILD)/top --cases $(TB_CASES) --gen $(TB_GEN) \
		--ld $(TB_LD) --cc $(RISCV_CC) --classes "$(TB_CLASSES)" --jobs $(COV_RUN_JOBS) \
		--known dv/tests/known_failures.txt --results $@.new
	mv $@.new $@

coverage-top: $(COV_TOP_RESULTS)

COV_REPORT = python3 $(COV_DIR)/report.py --data $(COV_BUILD)/merged.dat --files $(RTL_F) --units $(COV_DIR)/units.txt \
	--exclusions $(COV_DIR)/exclusions.txt --known $(COV_DIR)/known_figures.txt \
	--cover-points $(COV_DIR)/cover_points.txt --cover-misses $(COV_DIR)/cover_misses.txt \
	--results $(COV_TOP_RESULTS) --results $(COV_UNIT_RESULTS) --results $(BOUND_RESULTS) --traces $(COV_BUILD)/top --report $(COV_BUILD)/report.txt

coverage: $(COV_UNIT_STAMP) coverage-top $(BOUND_RESULTS)
	verilator_coverage --write $(COV_BUILD)/merged.dat $(COV_DATA)/*.dat
	verilator_coverage --write-info $(COV_BUILD)/merged.info $(COV_BUILD)/merged.dat
	$(COV_REPORT)

# records the figures of the last make coverage as the ones a later run must not fall below
coverage-record:
	$(COV_REPORT) --record
