# indexed-access bound harness on the simulator's build: make test-bound runs every class once at its largest n,
# make test-bound-full the whole sweep of masks and group sizes (part of make regress)

BOUND_BUILD := $(TB_BUILD)/bound
BOUND_SEED ?= 1
BOUND_ARGS = --ld $(TB_LD) --inc $(TB_CASES) --cc $(RISCV_CC) --seed $(BOUND_SEED) --jobs $(TB_JOBS) \
	--known dv/tests/bound_known.txt

.PHONY: test-bound test-bound-full

test-bound: $(TB_TOP_BIN)
	python3 dv/gen/aly_bound.py --bin $(TB_TOP_BIN) $(BOUND_ARGS) --build $(BOUND_BUILD)/quick --quick

test-bound-full: $(TB_TOP_BIN)
	python3 dv/gen/aly_bound.py --bin $(TB_TOP_BIN) $(BOUND_ARGS) --build $(BOUND_BUILD)/full

regress: test-bound-full
