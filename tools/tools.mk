# commands of the synthesis tool and the simulator; everything outside tools/ calls these targets and variables

GATESYN ?= gatesyn
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_DIR := $(BUILD)/synth

# the simulator's Verilator-compatible build, which takes Verilator's options and C++ harnesses
SIM_VERILATE ?= poppy verilate

# elaboration check: no latch, loop, undriven or multiply driven net
elab:
	@command -v $(GATESYN) >/dev/null || { echo "elab: gatesyn not found"; exit 1; }
	$(GATESYN) lint --top $(TOP) --rules chip --no-latches --check-all \
	  --ours $(MACRO_MODELS) -f $(RTL_F)

# whole-design synthesis and timing at the slow corner
synth:
	@command -v $(GATESYN) >/dev/null || { echo "synth: gatesyn not found"; exit 1; }
	mkdir -p $(SYNTH_DIR)
	cd $(SYNTH_DIR) && TMPDIR=/tmp $(GATESYN) $(REPO)/tools/synth.tcl $(REPO) $(ASAP7_LIB_DIR) $(JOBS)

# one unit, for a timing figure while the design changes: make synth-unit UNIT=aly_bank_queue
# (PORT_DELAY=0 for the unit's register-to-register paths alone)
UNIT ?= aly_bank_queue
PORT_DELAY ?= 1300
UNIT_FILES ?= rtl/pkg/aly_pkg.sv,rtl/mem/aly_agu_pkg.sv,rtl/mem/aly_store_hold.sv,rtl/mem/aly_bank_queue.sv
synth-unit:
	@command -v $(GATESYN) >/dev/null || { echo "synth-unit: gatesyn not found"; exit 1; }
	mkdir -p $(SYNTH_DIR)-$(UNIT)
	cd $(SYNTH_DIR)-$(UNIT) && TMPDIR=/tmp $(GATESYN) $(REPO)/tools/synth_unit.tcl $(REPO) $(ASAP7_LIB_DIR) $(JOBS) $(UNIT) $(UNIT_FILES) $(PORT_DELAY)

include tools/pnr.mk
include tools/gate.mk
