# Gromwell-L2

BUILD ?= build
JOBS ?= $(shell nproc)
RTL_LIST := rtl/gw_l2.f
TOP := gw_l2

include tools/tools.mk

.PHONY: all lint test elab model formal formal_progress formal_full coverage mutants synth pnr gls clean ci \
  ci-runs ci-runs-serial

all: lint test elab

# Verilator and slang on each shipped file list
lint:
	@echo "lint: verilator -Wall on $(RTL_LIST)"
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint_waivers.vlt -f $(RTL_LIST) \
	  -f rtl/common/macro_models.f
	@echo "lint: slang on $(RTL_LIST)"
	slang --top $(TOP) -f $(RTL_LIST) -f rtl/common/macro_models.f

# Self-checking unit and top-level tests on fixed seeds
test:
	bash dv/run_tests.sh "$(SIM_RUN)" dv/tests.list $(BUILD)/test $(JOBS)

# Protocol models, outside CI
model:
	bash dv/model/run_models.sh $(BUILD)/model

# Proofs of the age arbiter's grant rules and wait bound, the tracker's one
# owner per line with its covers, the tracker's step checks (bounded here,
# unbounded in formal_progress), the ingress credits and delivery, the memory
# interface's same-line order and the I/O port's order and counts
formal:
	cd dv/formal/age_arbiter && sby -f --prefix $(abspath $(BUILD))/formal/age_arbiter age_arbiter.sby
	cd dv/formal/tracker && sby -f --prefix $(abspath $(BUILD))/formal/tracker tracker.sby n2_prove
	cd dv/formal/tracker && sby -f --prefix $(abspath $(BUILD))/formal/tracker tracker.sby n3_prove
	cd dv/formal/tracker && sby -f --prefix $(abspath $(BUILD))/formal/tracker tracker.sby n3_cover
	cd dv/formal/tracker && sby -f --prefix $(abspath $(BUILD))/formal/tracker tracker.sby n4_prove
	cd dv/formal/tracker && timeout 600 sby -f --prefix $(abspath $(BUILD))/formal/tracker_life tracker_life.sby n2_step_bmc
	cd dv/formal/ingress && timeout 600 sby -f -j 2 --prefix $(abspath $(BUILD))/formal/ingress ingress.sby
	cd dv/formal/mem_if && timeout 600 sby -f -j 2 --prefix $(abspath $(BUILD))/formal/mem_if mem_if.sby
	cd dv/formal/io_port && timeout 600 sby -f -j 2 --prefix $(abspath $(BUILD))/formal/io_port io_port.sby

# Unbounded proof of the tracker's step checks at two entries, 13 to 29
# minutes, outside CI
formal_progress:
	cd dv/formal/tracker && timeout 1800 sby -f --prefix $(abspath $(BUILD))/formal/tracker_life tracker_life.sby n2_step

# The tracker's one owner per line with the invariants that are inductive in
# one step, at three, four and five entries (about 13 minutes), then at the
# shipped 32 entries a bounded check to a depth of 10 (about 22 minutes) and
# the unbounded proof, which stays undecided at its limit of 3,600 s. Outside
# CI.
formal_full:
	cd dv/formal/tracker && sby -f --prefix $(abspath $(BUILD))/formal/tracker_full tracker_full.sby n3_one_step
	cd dv/formal/tracker && sby -f --prefix $(abspath $(BUILD))/formal/tracker_full tracker_full.sby n4_one_step
	cd dv/formal/tracker && sby -f --prefix $(abspath $(BUILD))/formal/tracker_full tracker_full.sby n5_one_step
	cd dv/formal/tracker && sby -f --prefix $(abspath $(BUILD))/formal/tracker_full tracker_full.sby n32_bmc
	cd dv/formal/tracker && sby -f --prefix $(abspath $(BUILD))/formal/tracker_full tracker_full.sby n32_prove

# Line, branch and cover-point coverage in Verilator of the test list, less
# the tests named in $(COVERAGE_SKIP). With COVERAGE_SKIP empty every test
# runs, which dv/coverage_gain.py needs to write the skip list again.
COVERAGE_SKIP ?= dv/coverage_skip.txt

coverage:
	bash dv/coverage.sh dv/tests.list $(BUILD)/coverage $(JOBS) $(COVERAGE_SKIP)

clean:
	rm -rf $(BUILD)

# One-line RTL faults of the table, each on a copy, against its own test.
# A unit is listed once its own tests pass.
MUTANT_UNITS := common data_array mem_if ingress egress ctrl io_port maint bank

mutants:
	python3 dv/mutants/mutate.py run --sim "$(MUTANT_SIM)" --lint "$(SIM_LINT)" \
	  --build $(BUILD)/mutants --jobs $(JOBS) $(MUTANT_UNITS)

# What CI runs on every landing. Lint, elab and formal use one or two cores,
# so they run beside the simulations, and each prints its output when it ends.
ci:
	$(MAKE) --no-print-directory -j 3 --output-sync=target lint elab formal ci-runs

# The simulations run one target after another, each on every core, and print
# as they go. They run at a lower priority, because the proofs beside them
# have wall-clock limits.
ci-runs:
	nice -n 10 $(MAKE) --no-print-directory --output-sync=none ci-runs-serial

ci-runs-serial: test mutants coverage
.NOTPARALLEL: ci-runs-serial
