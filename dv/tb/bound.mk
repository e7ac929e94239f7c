# indexed-access bound harness: make test-bound

BOUND_BUILD := $(TB_BUILD)/bound
BOUND_SEED ?= 1

.PHONY: test-bound

test-bound: $(TB_BIN)
	python3 dv/gen/aly_bound.py --bin $(TB_BIN) --build $(BOUND_BUILD) --ld $(TB_LD) --inc $(TB_CASES) \
		--cc $(RISCV_CC) --seed $(BOUND_SEED) --jobs $(TB_JOBS) --known dv/tests/bound_known.txt
