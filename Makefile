# Gromwell-L2

BUILD ?= build
JOBS ?= $(shell nproc)
RTL_LIST := rtl/gw_l2.f
TOP := gw_l2

include tools/tools.mk

.PHONY: all lint test regress elab model formal formal_progress formal_full coverage mutants synth \
  pnr gls clean ci ci-checks ci-runs

all: lint test elab

# Verilator and slang on each shipped file list
lint:
	@echo "lint: verilator -Wall on $(RTL_LIST)"
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint_waivers.vlt -f $(RTL_LIST) \
	  -f rtl/common/macro_models.f
	@echo "lint: slang on $(RTL_LIST)"
	slang --top $(TOP) -f $(RTL_LIST) -f rtl/common/macro_models.f

# Self-checking unit and top-level tests on fixed seeds. make test runs the
# list less the seeds named in $(REGRESS_ONLY), and make regress runs every
# line of it in the simulator and then in the coverage build.
TESTS ?= dv/tests.list
REGRESS_ONLY ?= dv/regress_only.txt

test:
	@mkdir -p $(BUILD)
	python3 dv/ci_tests.py $(TESTS) $(REGRESS_ONLY) $(BUILD)/ci.list
	bash dv/run_tests.sh "$(SIM_RUN)" $(BUILD)/ci.list $(BUILD)/test $(JOBS)

regress:
	bash dv/regress.sh "$(SIM_RUN)" $(TESTS) $(BUILD)/regress $(JOBS)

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
# the unbounded proof, which stays undecided at its limit of 3,600 s, then the
# four-entry proof with a Load's displacement. Outside CI.
formal_full:
	cd dv/formal/tracker && sby -f --prefix $(abspath $(BUILD))/formal/tracker_full tracker_full.sby n3_one_step
	cd dv/formal/tracker && sby -f --prefix $(abspath $(BUILD))/formal/tracker_full tracker_full.sby n4_one_step
	cd dv/formal/tracker && sby -f --prefix $(abspath $(BUILD))/formal/tracker_full tracker_full.sby n5_one_step
	cd dv/formal/tracker && sby -f --prefix $(abspath $(BUILD))/formal/tracker_full tracker_full.sby n32_bmc
	cd dv/formal/tracker && sby -f --prefix $(abspath $(BUILD))/formal/tracker_full tracker_full.sby n32_prove
	cd dv/formal/tracker && sby -f --prefix $(abspath $(BUILD))/formal/tracker tracker.sby n4_load_prove

# Line, branch and cover-point coverage in Verilator of the test list, less
# the tests named in $(COVERAGE_SKIP). dv/coverage_gain.py writes the skip
# list again from a run of every test, such as the coverage part of
# make regress.
COVERAGE_SKIP ?= dv/coverage_skip.txt

coverage:
	bash dv/coverage.sh $(TESTS) $(BUILD)/coverage $(JOBS) $(COVERAGE_SKIP)

clean:
	rm -rf $(BUILD)

# One-line RTL faults of the table, each on a copy, against its own test.
# A unit is listed once its own tests pass.
MUTANT_UNITS := common data_array mem_if ingress egress ctrl io_port maint bank prefetch

mutants:
	python3 dv/mutants/mutate.py run --sim "$(MUTANT_SIM)" --lint "$(SIM_LINT)" \
	  --build $(BUILD)/mutants --jobs $(JOBS) $(MUTANT_UNITS)

# What CI runs on every landing. The proofs run first, with only lint and
# elab beside them at the lowest priority, because each proof has a
# wall-clock limit that simulations on the same cores could push it past.
# The simulations then run one target after another, each on every core.
ci:
	$(MAKE) --no-print-directory -j 2 --output-sync=target formal ci-checks
	$(MAKE) --no-print-directory ci-runs

ci-checks:
	nice -n 19 $(MAKE) --no-print-directory lint elab

ci-runs: test mutants coverage
.NOTPARALLEL: ci-runs
