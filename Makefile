# Cookstown-OFDM receive engine

BUILD ?= build
PYTHON ?= python3
BUILDS := small large
TOP := ck_ofdm_rx

include tools/tools.mk

TESTS :=
include $(sort $(wildcard dv/units/*/unit.mk))
include $(wildcard dv/top/top.mk)
include dv/top/targets.mk
include dv/formal/formal.mk
include dv/model/measure.mk
include dv/coverage.mk
TESTS += $(FORMAL_SVA_TESTS)

.PHONY: all ci lint lint-verilator lint-slang test test-ci elab mutants synth clean $(TESTS)

all: lint test elab

# Run every CI check and print one closing count
ci:
	$(PYTHON) scripts/run_checks.py

lint: lint-verilator lint-slang

LINT_VERILATOR := $(addprefix lint-verilator-,$(BUILDS))
LINT_SLANG := $(addprefix lint-slang-,$(BUILDS))
lint-verilator: $(LINT_VERILATOR)
lint-slang: $(LINT_SLANG)
.PHONY: $(LINT_VERILATOR) $(LINT_SLANG)

# Lint each shipped build with Verilator
$(LINT_VERILATOR): lint-verilator-%:
	@echo "lint: verilator $*"
	verilator --lint-only -Wall --top-module $(TOP) -f rtl/$(TOP)_$*.f -f dv/lib/macros.f rtl/lint_waivers.vlt

# Lint each shipped build with slang
$(LINT_SLANG): lint-slang-%:
	@echo "lint: slang $*"
	slang --top $(TOP) -Werror -f rtl/$(TOP)_$*.f -f dv/lib/macros.f

# Elaborate every shipped build with the synthesis tool's checks
elab:
	@mkdir -p $(BUILD)/elab
	@for build in $(BUILDS); do \
	  echo "elab: $$build"; \
	  $(ELAB_CMD) rtl/$(TOP)_$$build.f || exit 1; \
	done

test: $(TESTS)

# Run the tests that CI does not take from make coverage-rtl
test-ci: $(filter-out $(CI_VERILATOR_TESTS),$(TESTS))

# Run the drawn mutants of every unit whose tests are in CI
mutants:
	$(PYTHON) scripts/mutants.py run

# Synthesize every shipped build at the slow corner (outside CI)
include syn/macros.mk
SYNTH_BUILDS ?= $(BUILDS)
synth:
	@for build in $(SYNTH_BUILDS); do \
	  echo "synth: $$build"; \
	  $(SYNTH_CMD) $(TOP) rtl/$(TOP)_$$build.f syn/ck_ofdm_rx.sdc $(BUILD)/synth/$$build || exit 1; \
	  $(PYTHON) scripts/timing_summary.py $(BUILD)/synth/$$build || exit 1; \
	done

# Lay out one build (outside CI)
include syn/pnr.mk

# Run the synthesized netlist in the simulator (outside CI)
include dv/gate/gate.mk

clean:
	rm -rf $(BUILD)
