BANKQ_BUILD := $(or $(BUILD),build)/test-bankq
BANKQ_SEEDS ?= 1 2 3 4
BANKQ_VERILATOR ?= $(or $(VERILATOR),verilator)

BANKQ_RTL := \
	rtl/pkg/aly_pkg.sv \
	rtl/mem/aly_agu_pkg.sv \
	rtl/mem/aly_store_hold.sv \
	rtl/mem/aly_bank_queue.sv

BANKQ_TB := dv/unit/bankq/tb_bankq.sv

UNIT_TESTS += test-bankq

$(BANKQ_BUILD)/Vtb_bankq: $(BANKQ_RTL) $(BANKQ_TB)
	$(BANKQ_VERILATOR) --binary --timing --assert -j $(or $(JOBS),4) -Wno-fatal -Wno-lint -Wno-style \
		--top-module tb_bankq -Mdir $(BANKQ_BUILD) -o Vtb_bankq $(BANKQ_RTL) $(BANKQ_TB)

.PHONY: test-bankq
test-bankq: $(BANKQ_BUILD)/Vtb_bankq
	@for seed in $(BANKQ_SEEDS); do $(BANKQ_BUILD)/Vtb_bankq +seed=$$seed || exit 1; done
