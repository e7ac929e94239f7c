LSU_BUILD := $(or $(BUILD),build)/test-lsu
LSU_SEEDS ?= 1 2 3 4 5 6 7 8
LSU_VERILATOR ?= $(or $(VERILATOR),verilator)

LSU_RTL := \
	rtl/pkg/aly_pkg.sv \
	rtl/mem/aly_agu_pkg.sv \
	rtl/lib/aly_fifo.sv \
	rtl/mem/aly_pmp.sv \
	rtl/mem/aly_agu_seg.sv \
	rtl/mem/aly_agu_check.sv \
	rtl/mem/aly_agu_route.sv \
	rtl/mem/aly_agu_unit.sv \
	rtl/mem/aly_agu_elem.sv \
	rtl/mem/aly_agu_opq.sv \
	rtl/mem/aly_agu.sv \
	rtl/mem/aly_store_hold.sv \
	rtl/mem/aly_bank_queue.sv \
	rtl/mem/aly_ldu.sv \
	rtl/mem/aly_stu_axi.sv \
	rtl/mem/aly_stu.sv \
	rtl/mem/aly_lsu_wdog.sv \
	rtl/mem/aly_lsu_iq.sv \
	rtl/mem/aly_lsu_fault.sv \
	rtl/mem/aly_lsu_report.sv \
	rtl/mem/aly_lsu.sv

LSU_TB := dv/unit/lsu/tb_lsu.sv
AGU_KILL_TB := dv/unit/lsu/tb_agu_kill.sv
AGU_KILL_RTL := $(filter-out rtl/mem/aly_store_hold.sv rtl/mem/aly_bank_queue.sv rtl/mem/aly_ldu.sv \
	rtl/mem/aly_stu_axi.sv rtl/mem/aly_stu.sv rtl/mem/aly_lsu%.sv,$(LSU_RTL))
LSU_INC := dv/unit/lsu/tb_lsu_seg.svh dv/unit/lsu/tb_lsu_stream.svh

UNIT_TESTS += test-lsu

$(LSU_BUILD)/Vtb_lsu: $(LSU_RTL) $(LSU_TB) $(LSU_INC)
	$(LSU_VERILATOR) --binary --timing --assert -j $(or $(JOBS),4) -Wno-fatal -Wno-lint -Wno-style \
		-Idv/unit/lsu --top-module tb_lsu -Mdir $(LSU_BUILD) -o Vtb_lsu -CFLAGS -O0 $(LSU_RTL) $(LSU_TB)

# the address generator's kill state on its own
$(LSU_BUILD)/agu_kill/Vtb_agu_kill: $(AGU_KILL_RTL) $(AGU_KILL_TB)
	@mkdir -p $(LSU_BUILD)
	$(LSU_VERILATOR) --binary --timing --assert -j $(or $(JOBS),4) -Wno-fatal -Wno-lint -Wno-style \
		--top-module tb_agu_kill -Mdir $(LSU_BUILD)/agu_kill -o Vtb_agu_kill -CFLAGS -O0 $(AGU_KILL_RTL) $(AGU_KILL_TB)

.PHONY: test-lsu test-agu-kill
test-agu-kill: $(LSU_BUILD)/agu_kill/Vtb_agu_kill
	$(LSU_BUILD)/agu_kill/Vtb_agu_kill

test-lsu: $(LSU_BUILD)/Vtb_lsu $(LSU_BUILD)/agu_kill/Vtb_agu_kill
	@$(LSU_BUILD)/agu_kill/Vtb_agu_kill
	@for seed in $(LSU_SEEDS); do $(LSU_BUILD)/Vtb_lsu +seed=$$seed || exit 1; done
	@$(LSU_BUILD)/Vtb_lsu +seed=1 +only=sparse

.PHONY: test-lsu-segload test-lsu-sparse test-lsu-stream
test-lsu-segload: $(LSU_BUILD)/Vtb_lsu
	$(LSU_BUILD)/Vtb_lsu +seed=1 +only=seg_load_words

test-lsu-sparse: $(LSU_BUILD)/Vtb_lsu
	$(LSU_BUILD)/Vtb_lsu +seed=1 +only=sparse +verbose

test-lsu-stream: $(LSU_BUILD)/Vtb_lsu
	$(LSU_BUILD)/Vtb_lsu +seed=1 +only=stream
