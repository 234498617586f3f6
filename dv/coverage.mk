# Line and branch coverage under Verilator

COVERAGE_BUILD = $(BUILD)/coverage
COVERAGE_JOBS ?= $(shell nproc)
# CI runs this step beside the simulator's tests, the proofs and the mutants,
# so a build or a test may wait for a core: allow a model build an hour and a
# test 15 minutes before either counts as hung.
COVERAGE_BUILD_TIMEOUT ?= 3600
COVERAGE_TEST_TIMEOUT ?= 900

# The four-antenna top takes over 2,000 s of CPU to build under Verilator, so
# its top-level tests run in the simulator only. The unit tests of the units
# that repeat per antenna run at four antennas under Verilator as well.
COVERAGE_EXCLUDE ?= test-top-.*-large

.PHONY: coverage

# Run the simulation tests under Verilator, merge and report RTL coverage
coverage:
	$(PYTHON) scripts/coverage.py --build $(COVERAGE_BUILD) --jobs $(COVERAGE_JOBS) \
	  --timeout $(COVERAGE_TEST_TIMEOUT) --build-timeout $(COVERAGE_BUILD_TIMEOUT) $(foreach pattern,$(COVERAGE_EXCLUDE),--exclude '$(pattern)')
