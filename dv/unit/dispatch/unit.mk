# dispatch unit test

DISPATCH_DIR := dv/unit/dispatch
DISPATCH_BUILD := $(BUILD)/test-dispatch
DISPATCH_RTL := rtl/pkg/aly_pkg.sv rtl/core/aly_decode_pkg.sv rtl/core/aly_decode_opi.sv \
	rtl/core/aly_decode_opm.sv rtl/core/aly_decode_opf.sv rtl/core/aly_decode_opv.sv \
	rtl/core/aly_decode.sv rtl/core/aly_ibuf.sv rtl/core/aly_dispatch.sv
DISPATCH_SEED ?= 1

UNIT_TESTS += test-dispatch

.PHONY: test-dispatch
test-dispatch:
	$(VERILATOR) --cc --exe --build --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
		--top-module tb_dispatch -Mdir $(DISPATCH_BUILD) -o tb_dispatch \
		-CFLAGS "-O1 -std=c++17" \
		$(DISPATCH_RTL) $(DISPATCH_DIR)/tb_dispatch.sv \
		$(abspath $(DISPATCH_DIR)/tb_dispatch.cpp) $(abspath $(DISPATCH_DIR)/dispatch_model.cpp) \
		-CFLAGS -I$(abspath $(DISPATCH_DIR))
	$(DISPATCH_BUILD)/tb_dispatch +seed=$(DISPATCH_SEED)
