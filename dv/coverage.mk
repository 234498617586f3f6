# Line and branch coverage under Verilator

COVERAGE_BUILD = $(BUILD)/coverage
COVERAGE_JOBS ?= $(shell nproc)
# CI runs this step beside the simulator's tests, the proofs and the mutants,
# so a build or a test may wait for a core: allow a model build an hour and a
# test 15 minutes before either counts as hung.
COVERAGE_BUILD_TIMEOUT ?= 3600
COVERAGE_TEST_TIMEOUT ?= 900

# The four-antenna top takes over 2,000 s of CPU to build under Verilator, so
# its top-level tests run in the simulator only. The unit tests whose models
# take minutes to build run in the simulator only as well, because the
# one-antenna top level reaches all but about one percent of their lines.
COVERAGE_EXCLUDE ?= test-top-.*-large test-chest test-detect test-timing test-pilot-track test-fft test-equalize test-common

# CI takes the results of these tests from their Verilator runs, which also
# measure coverage, and does not run them in the simulator
CI_VERILATOR_TESTS = $(filter test-top-%-small,$(TESTS)) test-derotate test-framer test-input test-out-buffer test-regs

# The cover points of the four-antenna build come from the simulator's runs of
# its top-level tests, named here by their run folders.
COVER_SIM_TESTS = $(filter test-top-%-large,$(TESTS))
COVER_SIM_RUNS = $(subst -,_,$(patsubst test-%,%,$(COVER_SIM_TESTS)))

.PHONY: coverage coverage-rtl coverage-points

# Run line and branch coverage, the four-antenna top-level tests, then merge the cover points
coverage:
	@status=0; \
	$(MAKE) --no-print-directory coverage-rtl || status=1; \
	$(MAKE) --no-print-directory -k $(COVER_SIM_TESTS) || status=1; \
	$(MAKE) --no-print-directory coverage-points || status=1; \
	exit $$status

# Run the simulation tests under Verilator, merge and report RTL coverage
coverage-rtl:
	$(PYTHON) scripts/coverage.py --build $(COVERAGE_BUILD) --jobs $(COVERAGE_JOBS) \
	  --timeout $(COVERAGE_TEST_TIMEOUT) --build-timeout $(COVERAGE_BUILD_TIMEOUT) $(foreach pattern,$(COVERAGE_EXCLUDE),--exclude '$(pattern)') \
	  $(foreach target,$(CI_VERILATOR_TESTS),--report-results '$(target)')

# Merge the cover point counts of both simulators and check them against the waivers
coverage-points:
	$(PYTHON) scripts/cover_points.py --coverage $(COVERAGE_BUILD) --sim $(BUILD)/sim \
	  --waivers dv/top/cover_waivers.txt $(foreach run,$(COVER_SIM_RUNS),--sim-run $(run))
