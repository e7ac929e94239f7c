# generated programs on the design and on Spike, outside CI: make regress, make test-fred, make test-sparse

REGRESS_SEEDS ?= dv/tests/cases/regress_seeds.txt
REGRESS_BUILD := $(TB_BUILD)/regress
# the machine is shared, so four jobs unless TB_JOBS is given
REGRESS_JOBS ?= $(if $(filter command line environment,$(origin TB_JOBS)),$(TB_JOBS),4)

.PHONY: regress regress-clean test-fred test-sparse

# programs that passed with the same harness binary keep their result, so an interrupted run
# goes on where it stopped
regress: $(TB_TOP_BIN)
	@mkdir -p $(REGRESS_BUILD)
	{ python3 $(TB_DIR)/run_top.py --bin $(TB_TOP_BIN) --build $(REGRESS_BUILD) --cases $(TB_CASES) --gen $(TB_GEN) \
		--ld $(TB_LD) --cc $(RISCV_CC) --jobs $(REGRESS_JOBS) --spike $(SPIKE) \
		--seeds $(REGRESS_SEEDS) --no-directed --resume; echo $$? > $(REGRESS_BUILD)/status; } | tee $(TB_BUILD)/regress.log
	@exit $$(cat $(REGRESS_BUILD)/status)

regress-clean:
	rm -rf $(REGRESS_BUILD)

# FP reduction cycles from issue to retire, printed by fred_cycles
test-fred: $(TB_TOP_BIN)
	python3 $(TB_DIR)/run_top.py --bin $(TB_TOP_BIN) --build $(TB_BUILD)/fred --cases $(TB_CASES) --gen $(TB_GEN) \
		--ld $(TB_LD) --cc $(RISCV_CC) --jobs 1 --only '^fred_cycles$$' --known dv/tests/known_failures.txt

test-sparse: $(TB_TOP_BIN)
	python3 $(TB_DIR)/run_top.py --bin $(TB_TOP_BIN) --build $(TB_BUILD)/sparse --cases $(TB_CASES) --gen $(TB_GEN) \
		--ld $(TB_LD) --cc $(RISCV_CC) --jobs 1 --only '^masked_sparse_cycles$$' --known dv/tests/known_failures.txt
