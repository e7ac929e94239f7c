# the whole-design netlist of make synth in the simulator, with the kit's cell models:
# the reset check from unknown register values, and one top-level program on the harness

POPPY ?= poppy
GATE_DIR := $(BUILD)/gate
GATE_NETLIST := $(SYNTH_DIR)/aly_vpu_synth.v
ASAP7_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
# the sequential cells' tables start unknown in the simulator's four states
GATE_CELLS = $(wildcard $(ASAP7_CELL_DIR)/asap7sc7p5t_*_RVT_*.v) $(ASAP7_CELL_DIR)/empty.v

GATE_PROGRAM ?= chain_alu

.PHONY: gate-reset gate-top

$(GATE_NETLIST):
	$(MAKE) synth

gate-reset: $(GATE_NETLIST)
	@command -v $(POPPY) >/dev/null || { echo "gate-reset: $(POPPY) not found"; exit 1; }
	mkdir -p $(GATE_DIR)/reset
	cd $(GATE_DIR)/reset && $(POPPY) sim -nospecify --timescale 1ps/1ps --top tb_gate_reset --seed 1 \
	  $(REPO)/rtl/pkg/aly_pkg.sv $(GATE_CELLS) $(GATE_NETLIST) $(REPO)/$(MACRO_MODELS) \
	  $(REPO)/dv/gate/tb_gate_reset.sv > sim.log 2>&1; status=$$?; tail -5 sim.log; \
	  grep -q '^gate reset: every control output known' sim.log && [ $$status -eq 0 ]

# the harness with its backdoor in the macro models and its request monitor on the TCM, which
# synthesis keeps as a module; the window trace is left out, because the window is flattened
GATE_TB_SV := $(TB_DIR)/aly_ram_backdoor.sv $(TB_DIR)/aly_tcm_watch.sv
$(GATE_DIR)/top/Valy_vpu: $(GATE_NETLIST) $(TB_SRCS) $(TB_MODEL_SRCS) $(MACRO_MODELS) $(GATE_TB_SV)
	@command -v $(POPPY) >/dev/null || { echo "gate-top: $(POPPY) not found"; exit 1; }
	mkdir -p $(GATE_DIR)/top
	$(SIM_VERILATE) $(TB_VFLAGS) -j $(JOBS) -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1" \
	  -Mdir $(GATE_DIR)/top rtl/pkg/aly_pkg.sv $(GATE_CELLS) $(GATE_NETLIST) $(MACRO_MODELS) $(GATE_TB_SV) \
	  $(abspath $(TB_SRCS) $(TB_MODEL_SRCS)) > $(GATE_DIR)/top-build.log 2>&1 || { tail -40 $(GATE_DIR)/top-build.log; exit 1; }

gate-top: $(GATE_DIR)/top/Valy_vpu
	python3 $(TB_DIR)/run_top.py --bin $< --build $(GATE_DIR)/top/run --cases $(TB_CASES) --gen $(TB_GEN) \
	  --ld $(TB_LD) --cc $(RISCV_CC) --only '^$(GATE_PROGRAM)$$' --jobs 1 --results $(GATE_DIR)/top/results.txt
	grep -q '^PASS' $(GATE_DIR)/top/results.txt
