# generated programs on the design and on Spike, outside CI: make regress, make regress-store,
# make regress-fresh, make regress-all, make test-fred, make test-sparse

REGRESS_SEEDS ?= dv/tests/cases/regress_seeds.txt
REGRESS_BUILD := $(TB_BUILD)/regress
# the machine is shared, so four jobs unless TB_JOBS is given
REGRESS_JOBS ?= $(if $(filter command line environment,$(origin TB_JOBS)),$(TB_JOBS),4)

# fresh seeds: the records of REGRESS_SEEDS moved to REGRESS_FRESH_BASE, with their counts scaled
# to at least REGRESS_FRESH programs; the base is printed, so a failure can be run again
REGRESS_FRESH ?= 200
ifeq ($(origin REGRESS_FRESH_BASE),undefined)
REGRESS_FRESH_BASE := $(shell echo $$(( 1000000 + $$(date +%s) % 1000000 * 100 )))
endif
REGRESS_FRESH_BUILD := $(TB_BUILD)/regress-fresh/$(REGRESS_FRESH_BASE)

REGRESS_RUN = python3 $(TB_DIR)/run_top.py --bin $(TB_TOP_BIN) --cases $(TB_CASES) --gen $(TB_GEN) \
	--ld $(TB_LD) --cc $(RISCV_CC) --jobs $(REGRESS_JOBS) --spike $(SPIKE) --no-directed --resume
# fixed-seed programs listed as known issues; fresh seeds reuse the record names, so they are never matched
REGRESS_KNOWN := --known dv/tests/known_failures.txt

# the fixed-seed records of the store sequence, segment, AXI scatter, quarantine, watchdog and load cut classes alone
REGRESS_STORE_ONLY := ^reg_(stchain|segsp|segpmp|stmix|stecc|wdog|axiscat|quar|quaronly|wdogecc|axicut|axicutchain)_

.PHONY: regress regress-store regress-fresh regress-all regress-clean test-fred test-sparse

# programs that passed with the same harness binary keep their result, so an interrupted run
# goes on where it stopped; the bound sweep is make test-bound-full, never a prerequisite here
regress: $(TB_TOP_BIN)
	@mkdir -p $(REGRESS_BUILD)
	{ $(REGRESS_RUN) $(REGRESS_KNOWN) --build $(REGRESS_BUILD) --seeds $(REGRESS_SEEDS); echo $$? > $(REGRESS_BUILD)/status; } \
		| tee $(TB_BUILD)/regress.log
	@exit $$(cat $(REGRESS_BUILD)/status)

regress-store: $(TB_TOP_BIN)
	@mkdir -p $(TB_BUILD)/regress-store
	{ $(REGRESS_RUN) $(REGRESS_KNOWN) --build $(TB_BUILD)/regress-store --seeds $(REGRESS_SEEDS) --only '$(REGRESS_STORE_ONLY)'; \
		echo $$? > $(TB_BUILD)/regress-store/status; } | tee $(TB_BUILD)/regress-store.log
	@exit $$(cat $(TB_BUILD)/regress-store/status)

regress-fresh: $(TB_TOP_BIN)
	@mkdir -p $(REGRESS_FRESH_BUILD)
	@awk -v base=$(REGRESS_FRESH_BASE) -v want=$(REGRESS_FRESH) \
		'/^#/ || NF == 0 { next } { lines[++n] = $$0; for (i = 2; i <= NF; i++) if ($$i ~ /^count=/) total += substr($$i, 7) } \
		END { if (n == 0 || total == 0) exit 1; \
		  for (r = 1; r <= n; r++) { line = lines[r]; split(line, f, " "); out = f[1]; \
		    for (i = 2; i in f; i++) { \
		      if (f[i] ~ /^seed=/) f[i] = "seed=" (base + 10000 * r); \
		      else if (f[i] ~ /^count=/) { c = substr(f[i], 7); f[i] = "count=" int((c * want + total - 1) / total) } \
		      out = out " " f[i] } \
		    print out } }' $(REGRESS_SEEDS) > $(REGRESS_FRESH_BUILD)/seeds.txt
	@echo "regress-fresh: seeds from $(REGRESS_FRESH_BASE), $$(awk '{ for (i = 2; i <= NF; i++) if ($$i ~ /^count=/) s += substr($$i, 7) } END { print s }' $(REGRESS_FRESH_BUILD)/seeds.txt) programs"
	{ $(REGRESS_RUN) --build $(REGRESS_FRESH_BUILD) --seeds $(REGRESS_FRESH_BUILD)/seeds.txt; \
		echo $$? > $(REGRESS_FRESH_BUILD)/status; } | tee $(TB_BUILD)/regress-fresh.log
	@exit $$(cat $(REGRESS_FRESH_BUILD)/status)

# every part runs whatever the others give, and each result is printed on its own
regress-all:
	@status=0; \
	for part in regress regress-fresh test-bound-full; do \
	  if $(MAKE) --no-print-directory $$part; then echo "regress-all $$part: pass"; \
	  else echo "regress-all $$part: FAIL"; status=1; fi; \
	done; \
	exit $$status

regress-clean:
	rm -rf $(REGRESS_BUILD) $(TB_BUILD)/regress-fresh $(TB_BUILD)/regress-store

# FP reduction cycles from issue to retire, printed by fred_cycles
test-fred: $(TB_TOP_BIN)
	python3 $(TB_DIR)/run_top.py --bin $(TB_TOP_BIN) --build $(TB_BUILD)/fred --cases $(TB_CASES) --gen $(TB_GEN) \
		--ld $(TB_LD) --cc $(RISCV_CC) --jobs 1 --only '^fred_cycles$$' --known dv/tests/known_failures.txt

test-sparse: $(TB_TOP_BIN)
	python3 $(TB_DIR)/run_top.py --bin $(TB_TOP_BIN) --build $(TB_BUILD)/sparse --cases $(TB_CASES) --gen $(TB_GEN) \
		--ld $(TB_LD) --cc $(RISCV_CC) --jobs 1 --only '^masked_sparse_cycles$$' --known dv/tests/known_failures.txt
