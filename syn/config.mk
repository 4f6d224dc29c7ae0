export DESIGN_NAME = mpc_top
export PLATFORM = asap7

SYNTH_NETLIST ?= $(abspath $(dir $(DESIGN_CONFIG))../build/synth/mpc_top.v)
export SYNTH_NETLIST_FILES = $(SYNTH_NETLIST)
export SDC_FILE = $(abspath $(dir $(DESIGN_CONFIG))mpc_top.sdc)

# register-file macros of the layer queue and the log
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*

# the slow and fast corners, setup and hold timed at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
# The die is fixed rather than drawn from the cell area. Drawn at 50% from a netlist 4% larger,
# it moved the register files' pin edge by 95 sites, and the router left 1,769 violations, nearly
# all on M4 at their pins.
export DIE_AREA = 0 0 259.972 259.972
export CORE_AREA = 2.052 2.16 257.958 257.85
export MACRO_PLACE_HALO = 5 2
export MACRO_PLACEMENT_TCL = $(abspath $(dir $(DESIGN_CONFIG))macro_place.tcl)

# The rows stop 5 um short of the register files' pin edge. With 2 um the vertical wires along
# the column had no room beside the pins and crossed over the macros to reach them.
export MACRO_ROWS_HALO_X = 5
export MACRO_ROWS_HALO_Y = 2
export POST_PDN_TCL = $(abspath $(dir $(DESIGN_CONFIG))pin_edge_straps.tcl)

# The floorplan step applies no do-not-use list of its own, and its timing repair picked cells
# of the platform's list that no later step takes out again.
export PRE_FLOORPLAN_TCL = $(abspath $(dir $(DESIGN_CONFIG))floorplan_dont_use.tcl)

# Hold is last repaired on global routes, and the detailed routes take 5 to 7 ps of that slack
# at BC. The margin covers that change alone, because the SDC carries the hold uncertainty.
export HOLD_SLACK_MARGIN = 8

export POST_FINAL_REPORT_TCL = $(abspath $(dir $(DESIGN_CONFIG))pnr_slack.tcl)

export NUM_CORES := $(shell nproc)
