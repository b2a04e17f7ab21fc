# Command lines of the team tools, included by the top-level Makefile
#
# Simulation: poppy. Elaboration check and synthesis: gatesyn. Place and route:
# laypnr under the stock OpenROAD-flow-scripts flow. Equivalence: eqcheck.

TOOLS_DIR := $(CURDIR)/tools
ROUTER := $(shell command -v laypnr)

# Default simulator of make test; SIM=verilator picks Verilator
SIM ?= poppy
SIM_RUN := $(TOOLS_DIR)/sim.sh

TOOL_VERSIONS = poppy --version; gatesyn --version 2>/dev/null | head -n 1; laypnr --version; eqcheck --version

# Elaboration check
#
# The macro models are trusted and kept as black boxes. Any warning or error
# line of the log counts as a finding.
ELAB_RUN = gatesyn lint --top $(TOP) --rules chip --no-latches --portable \
	$(addprefix --ours ,$(GATE_MODELS)) $(addprefix --blackbox ,$(MACRO_CELLS)) -f $(SYN_LIST)
ELAB_FINDINGS := ^(Warning|ERROR):

# Synthesis, settings passed to tools/synth.tcl
SYN_ENV = SYN_TOP=$(TOP) SYN_FILELIST=$(SYN_LIST) SYN_SDC=$(SDC) SYN_OUT=$(SYNTH_DIR) \
	SYN_THREADS=$(NPROC) SYN_RESET=rst_n SYN_PARAMS="$(PARAMS)" \
	SYN_LIBS="$(SLOW_LIBS) $(MACRO_LIBS)" SYN_DONT_USE="$(DONT_USE_CELLS)" \
	SYN_TIE_HIGH="$(TIE_HIGH)" SYN_TIE_LOW="$(TIE_LOW)" SYN_PORT_BUFFER="$(PORT_BUFFER)"
SYN_RUN = $(SYN_ENV) gatesyn $(TOOLS_DIR)/synth.tcl
SYN_REPORT = $(PYTHON) $(TOOLS_DIR)/synth_report.py --dir $(SYNTH_DIR) --log $(SYNTH_DIR)/synth.log

# Place and route: the stock flow with the router as its OpenROAD and the
# synthesized netlist in place of the flow's own synthesis
PNR_RUN = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(PNR_DIR) \
	OPENROAD_EXE=$(ROUTER) SYNTH_NETLIST_FILES=$(PNR_NETLIST) NUM_CORES=$(NPROC) PNR_TOOL=laypnr

# Equivalence of the routed netlist with the RTL
EQ_RUN = $(TOOLS_DIR)/eqcheck.sh
