# layout of the units one at a time: synthesis, place and route under the stock flow,
# then equivalence of the routed netlist with the RTL

LAYPNR ?= laypnr
EQCHECK ?= eqcheck
PNR_DIR := $(BUILD)/pnr
PNR_CORES ?= $(JOBS)
# synthesis effort, raised for one unit with PNR_EFFORT_<unit> = 3
PNR_EFFORT ?= 2
PNR_UNITS ?= aly_csr aly_axi aly_tcm_bank aly_alu_cluster aly_mul aly_vrf_lane aly_dispatch aly_window \
	aly_agu aly_stu aly_lsu aly_perm aly_fpu

.PHONY: pnr pnr-report $(PNR_UNITS:%=pnr-%)

pnr: $(PNR_UNITS:%=pnr-%)
	$(MAKE) -s pnr-report

pnr-report:
	python3 syn/pnr/report.py $(PNR_DIR) $(PNR_UNITS)

# each unit: netlist, layout, equivalence; a failed step leaves its log and stops that unit
$(PNR_UNITS:%=pnr-%): pnr-%:
	@for tool in $(GATESYN) $(LAYPNR) $(EQCHECK); do \
	  command -v $$tool >/dev/null || { echo "pnr: $$tool not found"; exit 1; }; done
	rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*/eq
	cd $(PNR_DIR)/$* && TMPDIR=/tmp $(GATESYN) $(REPO)/tools/synth_layout.tcl $(REPO) $(ASAP7_LIB_DIR) \
	  $(PNR_CORES) $* $(PNR_DIR)/$* $(or $(PNR_EFFORT_$*),$(PNR_EFFORT)) > synth.log 2>&1 || { tail -20 synth.log; exit 1; }
	cd $(PNR_DIR)/$* && TMPDIR=/tmp $(MAKE) -j 1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(REPO)/syn/pnr/config.mk \
	  UNIT=$* UNIT_NETLIST=$(PNR_DIR)/$*/net.v UNIT_ROOT=$(REPO) WORK_HOME=$(PNR_DIR)/$*/flow \
	  OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) > flow.log 2>&1 || { tail -30 flow.log; exit 1; }
	cd $(PNR_DIR)/$* && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(REPO)/syn/pnr/config.mk \
	  UNIT=$* UNIT_NETLIST=$(PNR_DIR)/$*/net.v UNIT_ROOT=$(REPO) WORK_HOME=$(PNR_DIR)/$*/flow \
	  OPENROAD_EXE=$$(command -v $(LAYPNR)) RUN_SCRIPT=$(REPO)/syn/pnr/corners.tcl RUN_LOG_NAME_STEM=corners run \
	  > corners.out 2>&1 || { tail -20 corners.out; exit 1; }
	cp $(PNR_DIR)/$*/flow/results/asap7/$*/base/6_final.v $(PNR_DIR)/$*/eq/routed.v
	$(MAKE) -s pnr-eq-$*

# equivalence of a routed unit with its RTL. A unit of PNR_EQ_STEPS is too large for one search
# and is checked in two: the synthesized netlist against the RTL, then the routed netlist against
# the synthesized one, register by register
PNR_EQ_STEPS ?= aly_lsu
EQ_BUDGET ?= 1800
.PHONY: $(PNR_UNITS:%=pnr-eq-%)
$(PNR_UNITS:%=pnr-eq-%): pnr-eq-%:
	@command -v $(EQCHECK) >/dev/null || { echo "pnr: $(EQCHECK) not found"; exit 1; }
	@test -f $(PNR_DIR)/$*/eq/routed.v || { echo "pnr: $* has no routed netlist"; exit 1; }
	cp $(PNR_DIR)/$*/net.v $(PNR_DIR)/$*/ref.v $(PNR_DIR)/$*/ref.v.boxes $(PNR_DIR)/$*/eq/
	rm -f $(PNR_DIR)/$*/eq*.log
	for step in $(if $(filter $*,$(PNR_EQ_STEPS)),synthesis layout,rtl); do \
	  REPO=$(REPO) UNIT=$* LIBDIR=$(ASAP7_LIB_DIR) EQ_STEP=$$step EQ_BUDGET=$(EQ_BUDGET) EQ_THREADS=$(PNR_CORES) \
	    python3 $(REPO)/tools/eq_job.py > $(PNR_DIR)/$*/eq-$$step.yaml || exit 1; \
	  (cd $(PNR_DIR)/$* && $(EQCHECK) --config eq-$$step.yaml > eq-$$step.log 2>&1; \
	    echo "equivalence exit $$?" >> eq-$$step.log); \
	  tail -1 $(PNR_DIR)/$*/eq-$$step.log; \
	done
