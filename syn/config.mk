# Layout settings of hdq_top for the OpenROAD-flow-scripts flow on ASAP7
#
# The flow starts from the synthesized netlist (SYNTH_NETLIST_FILES, given by
# make pnr). DESIGN_NAME, the areas and the density may be overridden on the
# command line to lay out a reduced block from the same settings.

export PLATFORM = asap7
export DESIGN_NAME ?= hdq_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
export SDC_FILE = $(abspath $(SYN_DIR)constraints.sdc)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)

# RAM macros, one corner each
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x128.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeram_256x128.lib \
                         $(LIB_DIR)/fakeram7_2048x39.lib
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
#
# Four 256x128 macros (16.7 x 84 um) and sixteen 2048x39 macros (20.3 x 167 um)
# take about 59,000 um2. With about 70,000 um2 of standard cells at 60 %
# utilization the block needs some 180,000 um2, so the core is 436 um square.
export DIE_AREA ?= 0 0 440 440
export CORE_AREA ?= 2 2 438 438
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO ?= 2 2

# Reset recovery is timed from placement on, once the reset tree is buffered
export PRE_FLOORPLAN_TCL = $(abspath $(SYN_DIR)floorplan_pre.tcl)
export POST_FLOORPLAN_TCL = $(abspath $(SYN_DIR)floorplan_post.tcl)

# Repair hold to 10 ps past the constraints' hold uncertainty, since routing
# takes a few picoseconds back from paths that repair left just met
export HOLD_SLACK_MARGIN = 10

# Worst slack of each corner for the sign-off check
export POST_FINAL_REPORT_TCL = $(abspath $(SYN_DIR)corner_slack.tcl)
