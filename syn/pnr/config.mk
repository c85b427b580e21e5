# layout of mnt_top at array size N, from the netlist TOP_NETLIST
export PLATFORM = asap7
export DESIGN_NAME = mnt_top
export DESIGN_NICKNAME = mnt_top_n$(N)

export SYNTH_NETLIST_FILES = $(TOP_NETLIST)
export SDC_FILE = $(dir $(DESIGN_CONFIG))mnt_top.sdc

# memory macros, placed by the flow
MACROS = fakeram7_256x256 fakeram7_128x64 fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64 \
  fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# slow corner for optimization, both corners for sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# transitions are repaired to 80 % of the limit, because the estimate of the wires before
# detailed routing ran short: at N = 32 an address net of three scratchpad macros reached 342 ps
# after extraction against the 320 ps limit.
export SLEW_MARGIN = 20

export HOLD_SLACK_MARGIN ?= 25
export SETUP_SLACK_MARGIN ?= 0
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))repair_hold.tcl
export PRE_DETAIL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))pin_edge.tcl

export NUM_CORES ?= 4

# setup and hold per corner, written beside the flow's final report
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))report_corners.tcl
