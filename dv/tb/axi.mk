# cycles of 512-byte unit-stride AXI accesses at a fixed L2 latency: make test-axi-cycles

AXI_CYCLES_BUILD := $(TB_BUILD)/axi-cycles

.PHONY: test-axi-cycles

test-axi-cycles: $(TB_TOP_BIN)
	python3 $(TB_DIR)/run_top.py --bin $(TB_TOP_BIN) --build $(AXI_CYCLES_BUILD) --cases $(TB_CASES) --gen $(TB_GEN) \
		--ld $(TB_LD) --cc $(RISCV_CC) --jobs 1 --only '^axi_burst_cycles$$'
