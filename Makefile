# Hawkesbury-DAQ: lint, tests, elaboration, proofs, synthesis and layout
#
# Tests
#   make test TEST=<name> SEED=<n> runs one test; make test runs dv/tests/ci.list
#   ("name seed" lines) in parallel and ends with "N passed, N failed".
#   - unit_<unit> runs dv/unit/<unit>/: files.f (paths from the repository root,
#     top module tb), then optional gen.py --seed S --out DIR before the
#     simulation and optional check.py --seed S --dir DIR after it.
#   - A name with a file dv/burst/tests/<name>.svh or dv/quad/tests/<name>.svh
#     runs that testbench folder's gen.py, files.f (top tb) and check.py, with
#     the arguments of a top-level test.
#   - Any other name is a top-level test: dv/model/gen.py --test T --seed S
#     --out DIR, the simulation of dv/tb/tb.f (top tb), then dv/model/check.py
#     --test T --seed S --dir DIR.
#   - Every step runs in DIR = build/test/<name>/<seed>, and the simulation gets
#     +seed=S +dir=DIR (and +test=T at the top level).
#   - A test passes when every step exits 0 and the simulation log holds a line
#     that begins with "TEST PASSED".
#   - dv/tests/known_issues.list ("name seed checks reason") names failures that
#     are reported but do not fail a list run of make test. A single run still
#     exits 1 and prints the row after its result. The check of a top-level test
#     prints "CHECK PASSED name" or "CHECK FAILED name: n failures" for each of
#     its checks and ends with "CHECKS ENDED: r run, f failed". A listed run
#     counts as a known issue only when its check step failed and the failed
#     checks are exactly the row's (names joined by commas). Any other failure fails it as usual (a
#     build, the generator, the simulation with its assertions, a time-out, a
#     check step without its closing line, another check), and so does a
#     listed run that passes, until its row is removed. make coverage applies
#     the same rule to its runs.
#   - Top-level tests start hdq_top from a random two-state value drawn from the
#     seed (RANDOM_INIT=0 turns it off). A unit test asks for the same with a
#     file dv/unit/<unit>/random_init naming the modules, one a line.
#   - SIM=verilator runs the same tests in Verilator, and COVERAGE=1 adds line
#     and branch coverage to its builds.
#   - GATE=1 runs a test on the netlist of the last make synth of TOP, with the
#     cell and macro models and the RTL packages in place of TOP's simulation
#     list (a top-level test for hdq_top, a test of dv/burst for hdq_burst),
#     from unknown values. It fails if a control output of TOP is unknown on
#     any edge after reset is released.

SHELL := bash
.SHELLFLAGS := -euo pipefail -c
.DEFAULT_GOAL := help
.DELETE_ON_ERROR:

BUILD := $(CURDIR)/build
NPROC := $(shell nproc)
PYTHON ?= python3

# The instance, or with TOP=hdq_burst the burst trigger block, each with its own file
# lists, constraints, layout settings and gate-level check
TOP ?= hdq_top
ifeq ($(TOP),hdq_burst)
SIM_LIST := rtl/hdq_burst.f
SYN_LIST := rtl/hdq_burst_syn.f
SDC := $(CURDIR)/syn/burst/constraints.sdc
PNR_CONFIG ?= $(CURDIR)/syn/burst/config.mk
GATE_CHECKS := dv/gate/hdq_burst_gate_known.sv
# The testbench takes its port types from the packages, which hold no logic
GATE_PACKAGES := rtl/hdq_pkg.sv rtl/hdq_burst_pkg.sv
# The block imports the instance's package and leaves its own constants unused
TOP_LINT_WAIVERS := rtl/hdq_burst_lint.vlt
else ifeq ($(TOP),hdq_top)
SIM_LIST := rtl/hdq.f
SYN_LIST := rtl/hdq_syn.f
SDC := $(CURDIR)/syn/constraints.sdc
PNR_CONFIG ?= $(CURDIR)/syn/config.mk
# Bound into the netlist of a gate-level run: known control outputs after reset
GATE_CHECKS := dv/gate/hdq_gate_known.sv
GATE_PACKAGES := rtl/hdq_pkg.sv
else
$(error TOP is hdq_top or hdq_burst, not $(TOP))
endif
LINT_WAIVERS := rtl/lint.vlt
# Every top and its simulation and synthesis lists, for check-lists and lint whatever TOP is
LINT_TOPS := hdq_top hdq_burst
ALL_LISTS := rtl/hdq.f rtl/hdq_syn.f rtl/hdq_burst.f rtl/hdq_burst_syn.f
# slang's extra warnings, less two: useless-cast flags the explicit width casts
# that Verilator's WIDTH rule asks for, and case-redundant-default flags the
# default that every unique case keeps for unknown selects
SLANG_FLAGS := --quiet -Wextra -Wno-useless-cast -Wno-case-redundant-default -Werror
GATE_MODELS := dv/gate/hdq_fakeram_model.sv dv/gate/fakeram_256x128.sv dv/gate/fakeram7_2048x39.sv

TEST ?=
SEED ?= 1
# Test list of make test, dv/tests/ci.list unless given
TEST_LIST ?=
TEST_TIMEOUT ?= 900
# The coverage builds run a top-level test four to five times slower than the
# simulator does. A testbench's Verilator build has a time-out of the same length
# of its own, outside that of the test that makes it.
COVERAGE_TIMEOUT ?= 2400
RANDOM_INIT ?= 1
COVERAGE ?= 0
GATE ?= 0
# PIN=1 holds each job of make test to a core of its own, the first NPROC of those the run
# may use, so it is meant for a machine that runs nothing else
PIN ?= 0
# Mutant ids of make mutants, every row of the table unless given
MUTANTS ?=
# Build folder of a make test of this same tree, whose passes make mutants takes as its
# baseline instead of running those tests again (CI, right after its test step)
MUTANT_BASELINE ?=
# Top parameters of a reduced build for synth and pnr, as NAME=VALUE words
PARAMS ?=

# ASAP7 slow corner and macros
FLOW_HOME ?= /opt/orfs/flow
ASAP7_LIBS := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS := $(ASAP7_LIBS)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
             $(ASAP7_LIBS)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
             $(ASAP7_LIBS)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
             $(ASAP7_LIBS)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
             $(ASAP7_LIBS)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
MACRO_CELLS := fakeram_256x128 fakeram7_2048x39
MACRO_LIBS := $(patsubst %,$(ASAP7_LIBS)/%.lib,$(MACRO_CELLS))
DONT_USE_CELLS := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
TIE_HIGH := TIEHIx1_ASAP7_75t_R H
TIE_LOW := TIELOx1_ASAP7_75t_R L
PORT_BUFFER := BUFx2_ASAP7_75t_R
CELL_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
               $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# Synthesis and layout of each top in a folder of its own. The layout takes the
# netlist that make synth wrote last.
SYNTH_DIR := $(BUILD)/synth/$(TOP)
PNR_DIR := $(BUILD)/pnr/$(TOP)
PNR_NETLIST = $(SYNTH_DIR)/$(TOP).v
PNR_LOGS = $(PNR_DIR)/logs/asap7/$(TOP)/base
PNR_RESULTS = $(PNR_DIR)/results/asap7/$(TOP)/base
PNR_REPORTS = $(PNR_DIR)/reports/asap7/$(TOP)/base
# Every corner of the layout settings must meet setup and hold
PNR_CORNERS := $(shell sed -n 's/^export CORNERS *= *//p' $(PNR_CONFIG))

include tools/tools.mk

RUNTEST = $(PYTHON) dv/scripts/runtest.py --build $(BUILD) --timeout $(TEST_TIMEOUT) --jobs $(NPROC) $(if $(filter 1,$(PIN)),--pin) \
	$(if $(TEST_LIST),--list $(TEST_LIST)) \
	$(if $(filter verilator,$(SIM)),--sim verilator,--sim-run $(SIM_RUN)) \
	$(if $(filter 0,$(RANDOM_INIT)),--no-random-init) $(if $(filter 1,$(COVERAGE)),--coverage) \
	$(if $(filter 1,$(GATE)),--netlist $(PNR_NETLIST) --netlist-for $(SIM_LIST) \
	  --cell-models "$(GATE_PACKAGES) $(CELL_MODELS) $(GATE_MODELS) $(GATE_CHECKS)")

.PHONY: help lint lint-top check-lists elab elab-top test model-test coverage formal synth pnr mutants versions clean

help:
	@echo "make lint                     Verilator and slang on the simulation and synthesis builds of $(LINT_TOPS)"
	@echo "make elab                     synthesis elaboration check: no latch, loop, undriven or multiply driven net"
	@echo "make test                     the CI test list (dv/tests/ci.list), in parallel"
	@echo "make test TEST=name SEED=n    one test; SIM=verilator, COVERAGE=1, RANDOM_INIT=0, GATE=1, PIN=1"
	@echo "make model-test               the reference model's own tests (pytest in dv/model)"
	@echo "make coverage                 the CI test list less coverage_skip.list in Verilator, line and branch coverage of rtl/"
	@echo "make formal                   every proof in formal/"
	@echo "make synth                    synthesis of $(TOP) at the slow corner, area and slack"
	@echo "make pnr                      layout to GDS from the synthesized netlist, then equivalence"
	@echo "make mutants                  the mutants of dv/mutants/mutants.csv against their tests; MUTANTS=\"m048 m049\" runs those rows"
	@echo "make versions                 versions of the simulator, synthesis, router and equivalence check"
	@echo "make clean                    remove build/"

# File lists against rtl/
check-lists:
	@bash dv/scripts/check_lists.sh $(ALL_LISTS)

lint: check-lists
	@status=0; \
	for top in $(LINT_TOPS); do $(MAKE) --no-print-directory lint-top TOP=$$top || status=1; done; \
	exit $$status

lint-top:
	@mkdir -p $(BUILD)/lint
	@failed=0; \
	run() { \
	  local name=$(TOP)-$$1; shift; \
	  if "$$@" > $(BUILD)/lint/$$name.log 2>&1; then echo "PASS lint $$name"; \
	  else echo "FAIL lint $$name (build/lint/$$name.log)"; cat $(BUILD)/lint/$$name.log; failed=1; fi; \
	}; \
	run verilator-sim verilator --lint-only -Wall $(LINT_WAIVERS) $(TOP_LINT_WAIVERS) -f $(SIM_LIST) --top-module $(TOP); \
	run verilator-syn verilator --lint-only -Wall $(LINT_WAIVERS) $(TOP_LINT_WAIVERS) $(GATE_MODELS) -f $(SYN_LIST) --top-module $(TOP); \
	run slang-sim slang $(SLANG_FLAGS) -f $(SIM_LIST) --top $(TOP); \
	run slang-syn slang $(SLANG_FLAGS) $(GATE_MODELS) -f $(SYN_LIST) --top $(TOP); \
	exit $$failed

elab: check-lists
	@status=0; \
	for top in $(LINT_TOPS); do $(MAKE) --no-print-directory elab-top TOP=$$top || status=1; done; \
	exit $$status

elab-top:
	@mkdir -p $(BUILD)/elab
	@if $(ELAB_RUN) > $(BUILD)/elab/$(TOP).log 2>&1 \
	    && ! grep -Eq '$(ELAB_FINDINGS)' $(BUILD)/elab/$(TOP).log; then \
	  echo "PASS elab $(TOP)"; \
	else \
	  grep -E '$(ELAB_FINDINGS)' $(BUILD)/elab/$(TOP).log || cat $(BUILD)/elab/$(TOP).log; \
	  echo "FAIL elab $(TOP) (build/elab/$(TOP).log)"; exit 1; \
	fi

test:
	@mkdir -p $(BUILD)
	@$(RUNTEST) $(if $(TEST),--test $(TEST) --seed $(SEED))

# pytest exits 5 when it collected no test, which fails the target as any other nonzero exit
model-test:
	@$(PYTHON) -c 'import pytest' 2> /dev/null || { echo "pytest is not installed"; exit 1; }
	@cd dv/model && $(PYTHON) -m pytest -q -p no:cacheprovider

# The CI list in Verilator with coverage, in a build folder of its own, less
# the runs named in dv/tests/coverage_skip.list (COVERAGE_SKIP=/dev/null runs
# them all). dv/scripts/coverage_select.py writes that list from the per-test
# data of a coverage run.
COVERAGE_SKIP ?= dv/tests/coverage_skip.list
coverage:
	@rm -rf $(BUILD)/coverage && mkdir -p $(BUILD)/coverage
	@awk 'FILENAME == ARGV[1] { if ($$0 !~ /^#/ && NF) skip[$$1 " " $$2] = 1; next } !(($$1 " " $$2) in skip)' \
	  $(COVERAGE_SKIP) dv/tests/ci.list > $(BUILD)/coverage/tests.list
	@sed -n 's/^\([^#]\)/left out of the coverage run: \1/p' $(COVERAGE_SKIP)
	@status=0; \
	$(MAKE) --no-print-directory test SIM=verilator COVERAGE=1 BUILD=$(BUILD)/coverage TEST_TIMEOUT=$(COVERAGE_TIMEOUT) \
	  TEST_LIST=$(BUILD)/coverage/tests.list || status=1; \
	$(PYTHON) dv/scripts/coverage.py --build $(BUILD)/coverage --list $(BUILD)/coverage/tests.list || status=1; \
	exit $$status

formal:
	@$(PYTHON) dv/scripts/formal.py --build $(BUILD)/formal --jobs $(NPROC)

synth:
	@rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	@$(SYN_RUN) > $(SYNTH_DIR)/synth.log 2>&1 || { cat $(SYNTH_DIR)/synth.log; exit 1; }
	@$(SYN_REPORT)

# The flow runs from the netlist of the last make synth, then the routed
# netlist is checked and proved equal to the RTL
pnr:
	@test -f $(PNR_NETLIST) || { echo "no netlist at $(PNR_NETLIST): run make synth first"; exit 1; }
	@rm -rf $(PNR_DIR) && mkdir -p $(PNR_DIR)
	@echo "layout of $(TOP), log in $(PNR_DIR)/flow.log"
	@$(PNR_RUN) DESIGN_NAME=$(TOP) finish > $(PNR_DIR)/flow.log 2>&1 || { tail -n 40 $(PNR_DIR)/flow.log; exit 1; }
	@failed=0; \
	$(PYTHON) syn/pnr_check.py --logs $(PNR_LOGS) --results $(PNR_RESULTS) --reports $(PNR_REPORTS) \
	  --corners $(PNR_CORNERS) || failed=1; \
	$(EQ_RUN) --top $(TOP) --list $(SYN_LIST) --netlist $(PNR_RESULTS)/6_final.v --stages $(SYNTH_DIR)/stages \
	  --out $(PNR_DIR)/equivalence --libs "$(SLOW_LIBS) $(MACRO_LIBS)" --params "$(PARAMS)" || failed=1; \
	exit $$failed

mutants:
	@$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --jobs $(NPROC) $(if $(MUTANTS),--only $(MUTANTS)) \
	  $(if $(MUTANT_BASELINE),--baseline-from $(MUTANT_BASELINE))

versions:
	@$(TOOL_VERSIONS)

clean:
	rm -rf $(BUILD)
