# cycles per EG of back-to-back unit-stride TCM stores and of a TCM copy loop: make test-stream

.PHONY: test-stream

test-stream: $(TB_TOP_BIN)
	python3 $(TB_DIR)/run_top.py --bin $(TB_TOP_BIN) --build $(TB_BUILD)/stream --cases $(TB_CASES) --gen $(TB_GEN) \
		--ld $(TB_LD) --cc $(RISCV_CC) --jobs 1 --only '^store_stream_cycles$$' --known dv/tests/known_failures.txt
