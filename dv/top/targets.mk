TOP_TIMING_TESTS := test-top-timing-indoor-small test-top-timing-dense-small
# CI starts from one random state, make test-top-random-small from both
TOP_RANDOM_SEEDS := 1 2
TOP_RANDOM_CI_SEEDS := 1
TOP_RANDOM_GROUPS := regs single b2b
TOP_RANDOM_FILTER_regs := test_top_regs\.
TOP_RANDOM_FILTER_single := single_packet_then_valid_low
TOP_RANDOM_FILTER_b2b := back_to_back_packets_new_settings
TOP_RANDOM_TESTS := $(foreach seed,$(TOP_RANDOM_SEEDS),$(foreach group,$(TOP_RANDOM_GROUPS),test-top-random$(seed)-$(group)-small))
TOP_RANDOM_CI_TESTS := $(foreach seed,$(TOP_RANDOM_CI_SEEDS),$(foreach group,$(TOP_RANDOM_GROUPS),test-top-random$(seed)-$(group)-small))

TESTS += $(TOP_TIMING_TESTS) test-top-frequency-small test-top-sampling-small $(TOP_RANDOM_CI_TESTS)

# Target figures through the whole receiver
TOP_TARGETS := $(TOP_small) --test-module test_top_targets
TOP_TARGETS_DIR = --plusarg top_dir=$(abspath $(BUILD))/sim/$(1)
TOP_TARGETS_REPORT := $(PYTHON) dv/top/top_targets_report.py

.PHONY: $(TOP_TIMING_TESTS) test-top-frequency-small test-top-sampling-small measure-top measure-top-timing measure-top-frequency measure-top-sampling test-top-random-small

# CI subsets: 5 timing packets a profile, 5 offsets with both wrap edges, a 32-symbol sampling packet
$(TOP_TIMING_TESTS): test-top-timing-%-small:
	$(SIM_RUN) --name top_timing_$*_small $(TOP_TARGETS) --env COCOTB_TEST_FILTER=timing_through_top \
	  --env CK_TIMING_PROFILES=$* --env CK_TIMING_PACKETS=5 $(call TOP_TARGETS_DIR,top_timing_$*_small)

test-top-frequency-small:
	$(SIM_RUN) --name top_frequency_small $(TOP_TARGETS) --env COCOTB_TEST_FILTER=frequency_through_top \
	  --env CK_FREQUENCY_OFFSETS=ci $(call TOP_TARGETS_DIR,top_frequency_small)

test-top-sampling-small:
	$(SIM_RUN) --name top_sampling_small $(TOP_TARGETS) --env COCOTB_TEST_FILTER=sampling_through_top \
	  --env CK_SAMPLING_SYMBOLS=32 $(call TOP_TARGETS_DIR,top_sampling_small)

measure-top: measure-top-timing measure-top-frequency measure-top-sampling

# Run the two halves of the 200 timing packets side by side, then combine them
measure-top-timing:
	@status=0; \
	$(SIM_RUN) --name top_timing_indoor $(TOP_TARGETS) --env COCOTB_TEST_FILTER=timing_through_top \
	  --env CK_TIMING_PROFILES=indoor --env CK_TIMING_PACKETS=100 $(call TOP_TARGETS_DIR,top_timing_indoor) & indoor=$$!; \
	$(SIM_RUN) --name top_timing_dense $(TOP_TARGETS) --env COCOTB_TEST_FILTER=timing_through_top \
	  --env CK_TIMING_PROFILES=dense --env CK_TIMING_PACKETS=100 $(call TOP_TARGETS_DIR,top_timing_dense) & dense=$$!; \
	wait $$indoor || status=1; \
	wait $$dense || status=1; \
	$(TOP_TARGETS_REPORT) timing $(BUILD)/sim/top_timing_indoor $(BUILD)/sim/top_timing_dense || status=1; \
	exit $$status

measure-top-frequency:
	@status=0; \
	$(SIM_RUN) --name top_frequency $(TOP_TARGETS) --env COCOTB_TEST_FILTER=frequency_through_top \
	  --env CK_FREQUENCY_OFFSETS=all $(call TOP_TARGETS_DIR,top_frequency) || status=1; \
	$(TOP_TARGETS_REPORT) frequency $(BUILD)/sim/top_frequency || status=1; \
	exit $$status

measure-top-sampling:
	@status=0; \
	$(SIM_RUN) --name top_sampling $(TOP_TARGETS) --env COCOTB_TEST_FILTER=sampling_through_top \
	  --env CK_SAMPLING_SYMBOLS=64 --env CK_SAMPLING_CLEAN=1 $(call TOP_TARGETS_DIR,top_sampling) || status=1; \
	$(TOP_TARGETS_REPORT) sampling $(BUILD)/sim/top_sampling || status=1; \
	exit $$status

# Packet and register tests from a random state of every flop, one simulation per group
define TOP_RANDOM_RULE
.PHONY: test-top-random$(1)-$(2)-small
test-top-random$(1)-$(2)-small:
	$$(SIM_RUN) --name top_random$(1)_$(2)_small $$(TOP_small) --test-module test_top_targets,test_top_regs,test_top_packets \
	  --random-state $(1) --random-state-module ck_ofdm_rx \
	  --env 'COCOTB_TEST_FILTER=random_state_in_effect|$$(TOP_RANDOM_FILTER_$(2))' \
	  $$(call TOP_TARGETS_DIR,top_random$(1)_$(2)_small)
endef
$(foreach seed,$(TOP_RANDOM_SEEDS),$(foreach group,$(TOP_RANDOM_GROUPS),$(eval $(call TOP_RANDOM_RULE,$(seed),$(group)))))

test-top-random-small: $(TOP_RANDOM_TESTS)
