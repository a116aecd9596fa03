# Tool layer of the Gromwell-L2 build

GATESYN ?= gatesyn
LAYPNR ?= laypnr
POPPY ?= poppy
EQCHECK ?= eqcheck
TOOL_THREADS ?= 2

# One simulator thread per test, because the test runner already fills the
# cores with tests and a second thread cost more CPU time than it saved
SIM_THREADS ?= 1
export GATESYN LAYPNR POPPY EQCHECK TOOL_THREADS SIM_THREADS

# Simulator run of one test (file list, seed, plusargs) and build check of
# one testbench; assertions are on. The test runs keep each compiled
# testbench in a cache under the build folder.
SIM_CACHE ?= $(BUILD)/sim_cache
SIM_RUN := tools/sim_run.sh --cache $(SIM_CACHE)
SIM_LINT := tools/sim_lint.sh

# A mutant's test ends at its first error, because one error already fails it.
# Each mutant is a new text that is run once, so it stays out of the cache.
MUTANT_SIM := tools/sim_run.sh --stop-first

# Options that start the design from random register state, for the test
# list's @RANDOM_INIT marker
RANDOM_INIT := --two-state=random:7 --two-state-module gw_l2
export RANDOM_INIT

# Full design for synthesis, one bank at reduced size for layout
SYNTH_TOP ?= gw_l2
SYNTH_PARAMS ?= SETS=512
PNR_TOP ?= gw_bank
PNR_PARAMS ?= SETS=64

# Gate-level test: a testbench file list without the RTL, run on the
# synthesized netlist
GLS_TB ?= dv/tb/gls.f
GLS_TEST ?= smoke
GLS_SEED ?= 1

.PHONY: elab synth pnr gls

# Chip rules on the whole design: no latch, loop, undriven or multiply driven net
elab:
	tools/elab.sh $(TOP) $(RTL_LIST) $(BUILD)/elab

# Full design at the slow corner and 480 MHz, with the worst slack of each unit
synth:
	tools/synth.sh $(SYNTH_TOP) $(RTL_LIST) "$(SYNTH_PARAMS)" $(BUILD)/synth units
	python3 tools/synth_report.py $(BUILD)/synth

# One bank through layout and the equivalence check
pnr:
	tools/pnr.sh $(PNR_TOP) $(RTL_LIST) "$(PNR_PARAMS)" $(BUILD)/pnr

# Synthesized netlist from unknown values in the simulator
gls:
	tools/gls.sh $(SYNTH_TOP) $(BUILD)/synth/netlist.v $(GLS_TB) $(GLS_TEST) $(GLS_SEED) $(BUILD)/gls
