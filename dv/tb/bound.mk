# indexed-access bound harness on the simulator's build: make test-bound runs every class once at its largest n,
# make test-bound-full the whole sweep of masks and group sizes (part of make regress-all)

BOUND_BUILD := $(TB_BUILD)/bound
BOUND_SEED ?= 1
BOUND_ARGS = --ld $(TB_LD) --inc $(TB_CASES) --cc $(RISCV_CC) --seed $(BOUND_SEED) --jobs $(TB_JOBS) \
	--known dv/tests/bound_known.txt

BOUND_RESULTS := $(BOUND_BUILD)/quick/results.txt

.PHONY: test-bound test-bound-full

# the result line is the coverage report's record that the bound harness passed on this build
$(BOUND_RESULTS): $(TB_TOP_BIN) dv/gen/aly_bound.py dv/tests/bound_known.txt $(TB_CASES)/tb.inc $(TB_LD)
	@rm -f $@
	python3 dv/gen/aly_bound.py --bin $(TB_TOP_BIN) $(BOUND_ARGS) --build $(BOUND_BUILD)/quick --quick
	echo "PASS test-bound" > $@

test-bound: $(BOUND_RESULTS)

test-bound-full: $(TB_TOP_BIN)
	python3 dv/gen/aly_bound.py --bin $(TB_TOP_BIN) $(BOUND_ARGS) --build $(BOUND_BUILD)/full
