# commands of the team's commercial tools; everything outside tools/ calls these targets

GATESYN ?= gatesyn
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_DIR := $(BUILD)/synth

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

include tools/pnr.mk
