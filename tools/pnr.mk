# layout of the units one at a time: synthesis, place and route under the stock flow,
# then equivalence of the routed netlist with the RTL

LAYPNR ?= laypnr
EQCHECK ?= eqcheck
PNR_DIR := $(BUILD)/pnr
PNR_CORES ?= $(JOBS)
# synthesis effort, raised for one unit with PNR_EFFORT_<unit> = 3
PNR_EFFORT ?= 2
# submodules kept in synthesis, so that the equivalence check of a large unit takes them one by one
PNR_KEEP_aly_lsu ?= aly_agu aly_ldu aly_stu aly_lsu_wdog aly_lsu_iq aly_lsu_fault aly_lsu_report \
	aly_bank_queue aly_ldu_axi
PNR_KEEP_aly_ldu ?= aly_bank_queue aly_ldu_axi
# the price of a percent of the period in percent of area (set_opt_config -area_per_period), raised for
# one unit with PNR_AREA_PER_PERIOD_<unit>. At the default of 1.2, and 3 near the target, the setup
# repair of these two stops with room left in their cores: at 10 it rebuilds the gate of
# o_cp_issue_ready, and shortens the abort paths of aly_lsu's own logic by about 50 ps
PNR_AREA_PER_PERIOD_aly_vpu_glue ?= 10
PNR_AREA_PER_PERIOD_aly_lsu_glue ?= 10
PNR_UNITS ?= aly_csr aly_axi aly_tcm aly_alu_cluster aly_mul_cluster aly_vrf aly_dispatch aly_window \
	aly_agu aly_ldu aly_stu aly_lsu_glue aly_perm aly_fpu_cluster aly_vpu_glue
# a unit named MODULE_glue is the logic of MODULE outside the children of PNR_BOXES_<unit>: MODULE is
# synthesized with them as black boxes, syn/pnr/glue.py takes its own cells out as the unit, and the
# equivalence check compares a wrapper of the boxes and the routed unit with the RTL
PNR_BOXES_aly_vpu_glue ?= aly_dispatch aly_window aly_vrf aly_alu_cluster aly_mul_cluster aly_fpu_cluster \
	aly_perm aly_lsu aly_tcm aly_axi aly_csr
PNR_BOXES_aly_lsu_glue ?= aly_agu aly_ldu aly_stu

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
	cat $(REPO)/syn/pnr/aly_unit.sdc $(wildcard $(REPO)/syn/pnr/units/$*.sdc) > $(PNR_DIR)/$*/unit.sdc
	cd $(PNR_DIR)/$* && TMPDIR=/tmp $(GATESYN) $(REPO)/tools/synth_layout.tcl $(REPO) $(ASAP7_LIB_DIR) \
	  $(PNR_CORES) $(patsubst %_glue,%,$*) $(PNR_DIR)/$* $(or $(PNR_EFFORT_$*),$(PNR_EFFORT)) "$(PNR_KEEP_$*)" \
	  "$(PNR_BOXES_$*)" > synth.log 2>&1 || { tail -20 synth.log; exit 1; }
	$(if $(PNR_BOXES_$*),cd $(PNR_DIR)/$* && mv net.v boxed.v && python3 $(REPO)/syn/pnr/glue.py boxed.v \
	  $(patsubst %_glue,%,$*) $(ASAP7_LIB_DIR) net.v wrap.v > glue.log 2>&1 || { cat glue.log; exit 1; })
	cd $(PNR_DIR)/$* && TMPDIR=/tmp $(if $(PNR_AREA_PER_PERIOD_$*),PNR_AREA_PER_PERIOD=$(PNR_AREA_PER_PERIOD_$*) \
	  POST_FLOORPLAN_TCL=$(REPO)/tools/layout_price.tcl) $(MAKE) -j 1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(REPO)/syn/pnr/config.mk \
	  UNIT=$* UNIT_NETLIST=$(PNR_DIR)/$*/net.v UNIT_SDC=$(PNR_DIR)/$*/unit.sdc WORK_HOME=$(PNR_DIR)/$*/flow \
	  OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) > flow.log 2>&1 || { tail -30 flow.log; exit 1; }
	cd $(PNR_DIR)/$* && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(REPO)/syn/pnr/config.mk \
	  UNIT=$* UNIT_NETLIST=$(PNR_DIR)/$*/net.v UNIT_SDC=$(PNR_DIR)/$*/unit.sdc WORK_HOME=$(PNR_DIR)/$*/flow \
	  OPENROAD_EXE=$$(command -v $(LAYPNR)) RUN_SCRIPT=$(REPO)/syn/pnr/corners.tcl RUN_LOG_NAME_STEM=corners run \
	  > corners.out 2>&1 || { tail -20 corners.out; exit 1; }
	cp $(PNR_DIR)/$*/flow/results/asap7/$*/base/6_final.v $(PNR_DIR)/$*/eq/routed.v
	$(MAKE) -s pnr-eq-$*

# equivalence of a routed unit with its RTL. A unit of PNR_EQ_STEPS is too large for one search
# and is checked in steps: each module kept in synthesis (PNR_KEEP_<unit>) and the unit's own
# module against their RTL, with the kept modules below them as boxes, then the routed netlist
# against the synthesized one, register by register. eq-steps lists the steps that must pass
PNR_EQ_STEPS ?= aly_lsu aly_ldu
EQ_BUDGET ?= 1800
# PNR_EQ_ONLY=STEPS repeats those steps alone and keeps the logs of the others
PNR_EQ_ONLY ?=
pnr_eq_list = $(if $(filter $(1),$(PNR_EQ_STEPS)),$(PNR_KEEP_$(1)) $(1) layout,rtl)
PNR_RTL_FILES = $(addprefix $(REPO)/,$(shell cat $(REPO)/rtl/aly_vpu.f))
.PHONY: $(PNR_UNITS:%=pnr-eq-%)
$(PNR_UNITS:%=pnr-eq-%): pnr-eq-%:
	@command -v $(EQCHECK) >/dev/null || { echo "pnr: $(EQCHECK) not found"; exit 1; }
	@test -f $(PNR_DIR)/$*/eq/routed.v || { echo "pnr: $* has no routed netlist"; exit 1; }
	cp $(PNR_DIR)/$*/net.v $(PNR_DIR)/$*/ref.v $(PNR_DIR)/$*/ref.v.boxes $(wildcard $(PNR_DIR)/$*/wrap.v) $(PNR_DIR)/$*/eq/
	echo $(call pnr_eq_list,$*) > $(PNR_DIR)/$*/eq-steps
	for step in $(or $(PNR_EQ_ONLY),$(call pnr_eq_list,$*)); do \
	  rm -f $(PNR_DIR)/$*/eq-$$step.log; \
	  (cd $(PNR_DIR)/$* && REPO=$(REPO) UNIT=$* EQ_TOP=$(patsubst %_glue,%,$*) EQ_WRAP=$(if $(PNR_BOXES_$*),eq/wrap.v) \
	    LIBDIR=$(ASAP7_LIB_DIR) EQ_STEP=$$step EQ_BUDGET=$(EQ_BUDGET) EQ_THREADS=$(PNR_CORES) \
	    EQ_KEPT="$(PNR_KEEP_$*)" python3 $(REPO)/tools/eq_job.py) > $(PNR_DIR)/$*/eq-$$step.yaml || exit 1; \
	  if [ $$step != rtl ] && [ $$step != layout ]; then \
	    (cd $(PNR_DIR)/$* && TMPDIR=/tmp $(GATESYN) ref --top $$step --lib $(ASAP7_LIB_DIR)/fakeram7_2048x39.lib \
	      --blackbox fakeram7_2048x39 $$(sed 's/^/--blackbox /' eq/boxes-$$step.txt) --ignore-assertions \
	      --findings eq/ref-$$step.found -o eq/ref-$$step.v $(PNR_RTL_FILES) > eq-ref-$$step.out 2>&1) \
	      || { tail -5 $(PNR_DIR)/$*/eq-ref-$$step.out; exit 1; }; \
	  fi; \
	  (cd $(PNR_DIR)/$* && $(EQCHECK) --config eq-$$step.yaml > eq-$$step.log 2>&1; \
	    echo "equivalence exit $$?" >> eq-$$step.log); \
	  echo "$$step: $$(tail -1 $(PNR_DIR)/$*/eq-$$step.log)"; \
	done
