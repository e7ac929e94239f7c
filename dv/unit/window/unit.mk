WINDOW_BUILD ?= build/test-window
WINDOW_SEEDS := 1 2 3 4 5 6 7 8
WINDOW_INSNS := 3000
WINDOW_SOURCES := \
  rtl/pkg/aly_pkg.sv \
  rtl/core/aly_window_pkg.sv \
  rtl/core/aly_window_uq.sv \
  rtl/core/aly_issue_seq.sv \
  rtl/core/aly_window_elem.sv \
  rtl/core/aly_window_skip.sv \
  rtl/core/aly_scoreboard.sv \
  rtl/core/aly_wresv.sv \
  rtl/core/aly_rdport_alloc.sv \
  rtl/core/aly_wp1_arb.sv \
  rtl/core/aly_window_issue.sv \
  rtl/core/aly_window_retire.sv \
  rtl/core/aly_window.sv \
  dv/unit/window/tb_window.sv

# the testbench loops unit latency back through o_mul_op and o_fpu_op
WINDOW_VFLAGS := --binary --timing --assert --timescale 1ns/1ps -j 3 -O2 --x-assign unique --x-initial unique \
  -Wno-UNOPTFLAT -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND -Wno-CASEINCOMPLETE --top-module tb_window

UNIT_TESTS += test-window

.PHONY: test-window
test-window: $(WINDOW_BUILD)/Vtb_window
	@set -e; for seed in $(WINDOW_SEEDS); do \
	  $(WINDOW_BUILD)/Vtb_window +seed=$$seed +insns=$(WINDOW_INSNS) +verilator+seed+$$seed \
	    +verilator+rand+reset+2; \
	done; \
	$(WINDOW_BUILD)/Vtb_window +seed=1 +insns=40 +perf

$(WINDOW_BUILD)/Vtb_window: $(WINDOW_SOURCES) dv/unit/window/unit.mk
	@mkdir -p $(WINDOW_BUILD)
	verilator $(WINDOW_VFLAGS) -Mdir $(WINDOW_BUILD) -o Vtb_window $(WINDOW_SOURCES) \
	  > $(WINDOW_BUILD)/build.log 2>&1 || (cat $(WINDOW_BUILD)/build.log; exit 1)
