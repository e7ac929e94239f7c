# layout of one unit at a time; the caller sets UNIT, UNIT_NETLIST and UNIT_SDC, the shared
# constraints followed by the unit's own
export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export VERILOG_FILES = $(UNIT_NETLIST)
export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export SDC_FILE = $(UNIT_SDC)

# both corners, slow for setup and fast for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# the TCM holds sixteen 2048x39 macros, each 20.3 by 166.6 um, two to a bank, so its core
# is sized by hand for two rows of eight with room for the bank logic between them
ifeq ($(UNIT),aly_tcm)
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export DIE_AREA = 0 0 420 400
export CORE_AREA = 4 4 416 396
# the tree builder left 297 ps of skew between the registers beside the macros and the rest,
# which hold repair could not pad out, so the skew is bounded
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -max_skew 40
else ifeq ($(UNIT),aly_vpu_glue)
# a few hundred gates with some 1,600 ports, so the die is sized for its pins
export DIE_AREA = 0 0 45 45
export CORE_AREA = 2 2 43 43
else ifeq ($(UNIT),aly_ldu)
# at 50% the bank queues' held words left 35% of the die over its routing capacity in
# global routing
export CORE_UTILIZATION = 40
else ifeq ($(UNIT),aly_perm)
# the crossbar is wires more than cells: at 50% detailed routing started from 88,000
# violations, at 35% it starts from about 32,000 and clears them
export CORE_UTILIZATION = 35
else
export CORE_UTILIZATION = 50
endif

export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
ifeq ($(UNIT),aly_perm)
export PLACE_DENSITY = 0.45
else
export PLACE_DENSITY = 0.60
endif
export HOLD_SLACK_MARGIN = 10
export SETUP_SLACK_MARGIN = 0
export SKIP_LAST_GASP = 1

# pins on every track, because units such as the store unit have more ports than a die of
# their cell area has every second track for
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
