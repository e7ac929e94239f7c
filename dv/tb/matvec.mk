# FMA utilization of the 64x64 FP64 matrix-vector product: make test-matvec

MATVEC_BUILD := $(TB_BUILD)/matvec

.PHONY: test-matvec

test-matvec: $(TB_TOP_BIN)
	python3 $(TB_DIR)/run_top.py --bin $(TB_TOP_BIN) --build $(MATVEC_BUILD) --cases $(TB_CASES) --gen $(TB_GEN) \
		--ld $(TB_LD) --cc $(RISCV_CC) --jobs 1 --only '^matvec_'
