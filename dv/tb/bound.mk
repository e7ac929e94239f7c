# indexed-access bound harness on the simulator's build: make test-bound runs the CI set (every class
# at its largest n, at every n up to 16 and at its worst case in the last full sweep), make
# test-bound-full adds sparse masks and last-element masks (part of make regress-all)

BOUND_BUILD := $(TB_BUILD)/bound
BOUND_SEED ?= 1
BOUND_ARGS = --ld $(TB_LD) --inc $(TB_CASES) --cc $(RISCV_CC) --seed $(BOUND_SEED) --jobs $(TB_JOBS) \
	--known dv/tests/bound_known.txt --worst dv/tests/bound_worst.txt

BOUND_RESULTS := $(BOUND_BUILD)/ci/results.txt

.PHONY: test-bound test-bound-full

# the result line is the coverage report's record that the bound harness passed on this build
$(BOUND_RESULTS): $(TB_TOP_BIN) dv/gen/aly_bound.py dv/tests/bound_known.txt dv/tests/bound_worst.txt \
		$(TB_CASES)/tb.inc $(TB_LD)
	@rm -f $@
	python3 dv/gen/aly_bound.py --bin $(TB_TOP_BIN) $(BOUND_ARGS) --build $(BOUND_BUILD)/ci --mode ci
	echo "PASS test-bound" > $@

test-bound: $(BOUND_RESULTS)

test-bound-full: $(TB_TOP_BIN)
	python3 dv/gen/aly_bound.py --bin $(TB_TOP_BIN) $(BOUND_ARGS) --build $(BOUND_BUILD)/full --mode full
