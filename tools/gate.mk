# the whole-design netlist of make synth in the simulator, with the kit's cell models:
# the reset check from unknown register values

POPPY ?= poppy
GATE_DIR := $(BUILD)/gate
GATE_NETLIST := $(SYNTH_DIR)/aly_vpu_synth.v
ASAP7_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
# the sequential cells' tables start unknown in the simulator's four states
GATE_CELLS = $(wildcard $(ASAP7_CELL_DIR)/asap7sc7p5t_*_RVT_*.v) $(ASAP7_CELL_DIR)/empty.v

.PHONY: gate-reset

$(GATE_NETLIST):
	$(MAKE) synth

gate-reset: $(GATE_NETLIST)
	@command -v $(POPPY) >/dev/null || { echo "gate-reset: $(POPPY) not found"; exit 1; }
	mkdir -p $(GATE_DIR)/reset
	cd $(GATE_DIR)/reset && $(POPPY) sim -nospecify --timescale 1ps/1ps --top tb_gate_reset --seed 1 \
	  $(REPO)/rtl/pkg/aly_pkg.sv $(GATE_CELLS) $(GATE_NETLIST) $(REPO)/$(MACRO_MODELS) \
	  $(REPO)/dv/gate/tb_gate_reset.sv > sim.log 2>&1; status=$$?; tail -5 sim.log; \
	  grep -q '^gate reset: every control output known' sim.log && [ $$status -eq 0 ]
