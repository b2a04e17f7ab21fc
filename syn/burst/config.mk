# Layout settings of hdq_burst for the OpenROAD-flow-scripts flow on ASAP7
#
# The flow starts from the synthesized netlist (SYNTH_NETLIST_FILES, given by
# make pnr TOP=hdq_burst). The block has no RAM macro.

export PLATFORM = asap7
export DESIGN_NAME ?= hdq_burst
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
export SDC_FILE = $(abspath $(SYN_DIR)constraints.sdc)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# Floorplan, set from the synthesized area at about 60 % utilization
export DIE_AREA ?= 0 0 200 200
export CORE_AREA ?= 2 2 198 198
export PLACE_DENSITY ?= 0.60

# Reset recovery is timed from placement on, as in the instance
export PRE_FLOORPLAN_TCL = $(abspath $(SYN_DIR)../floorplan_pre.tcl)
export POST_FLOORPLAN_TCL = $(abspath $(SYN_DIR)../floorplan_post.tcl)

# Worst slack of each corner for the sign-off check
export POST_FINAL_REPORT_TCL = $(abspath $(SYN_DIR)../corner_slack.tcl)
