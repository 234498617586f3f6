# Line and branch coverage under Verilator

COVERAGE_BUILD = $(BUILD)/coverage
COVERAGE_JOBS ?= $(shell nproc)

.PHONY: coverage

# Run every simulation test under Verilator, merge and report RTL coverage
coverage:
	$(PYTHON) scripts/coverage.py --build $(COVERAGE_BUILD) --jobs $(COVERAGE_JOBS)
