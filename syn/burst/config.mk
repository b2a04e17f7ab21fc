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

# Floorplan
#
# Synthesis gives about 7,460 um2 of standard cells. At 60 % utilization the
# core needs some 12,400 um2, so it is 112 um square. The placement density
# is set above that utilization, as the placer cannot spread the cells thinner
# than the core allows.
export DIE_AREA ?= 0 0 116 116
export CORE_AREA ?= 2 2 114 114
export PLACE_DENSITY ?= 0.70

# Reset recovery is timed from placement on, as in the instance
export PRE_FLOORPLAN_TCL = $(abspath $(SYN_DIR)../floorplan_pre.tcl)
export POST_FLOORPLAN_TCL = $(abspath $(SYN_DIR)../floorplan_post.tcl)

# Repair hold to 10 ps past the constraints' hold uncertainty, since routing
# takes a few picoseconds back from paths that repair left just met
export HOLD_SLACK_MARGIN = 10

# Worst slack of each corner for the sign-off check
export POST_FINAL_REPORT_TCL = $(abspath $(SYN_DIR)../corner_slack.tcl)
