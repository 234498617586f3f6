# Line and branch coverage under Verilator

COVERAGE_BUILD = $(BUILD)/coverage
COVERAGE_JOBS ?= $(shell nproc)

# The four-antenna top takes over 2,000 s of CPU to build under Verilator, so
# allow a build 2,400 s before it counts as hung.
COVERAGE_BUILD_TIMEOUT ?= 2400

.PHONY: coverage

# Run every simulation test under Verilator, merge and report RTL coverage
coverage:
	$(PYTHON) scripts/coverage.py --build $(COVERAGE_BUILD) --jobs $(COVERAGE_JOBS) --build-timeout $(COVERAGE_BUILD_TIMEOUT)
