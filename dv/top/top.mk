# Receiver top level through its ports, on the small and large builds
TOP_TB := --top ck_ofdm_rx_tb --src dv/top/ck_ofdm_rx_tb.sv --pythonpath dv/top --pythonpath dv/lib --pythonpath dv/model
TOP_MACROS := $(if $(wildcard dv/lib/macros.f),-f dv/lib/macros.f)

# The cover points watch the RTL's inner signals, so only RTL runs bind them
TOP_COVER := --src dv/top/ck_ofdm_rx_cover.sv
TOP_small := -f rtl/ck_ofdm_rx_small.f $(TOP_MACROS) $(TOP_TB) $(TOP_COVER) --env CK_NUM_ANT=1
TOP_large := -f rtl/ck_ofdm_rx_large.f $(TOP_MACROS) $(TOP_TB) $(TOP_COVER) --env CK_NUM_ANT=4

# Define test-top-NAME-BUILD running the tests of one module that match a filter, listed in
# TESTS or in the list named by the fifth argument
define top_run
test-top-$(1)-$(2):
	$$(SIM_RUN) --name top_$(subst -,_,$(1))_$(2) $$(TOP_$(2)) --test-module $(3) --env 'COCOTB_TEST_FILTER=$(4)' --plusarg top_dir=$$(abspath $$(BUILD))/sim/top_$(subst -,_,$(1))_$(2)
$(if $(5),$(5),TESTS) += test-top-$(1)-$(2)
endef

# The four-antenna repeats of the one-antenna build's drop, disable, reset, stall, gap and slip
# tests take about an hour of CPU together, so they run in make test-top-large-repeats outside CI.
# CI runs the four-antenna tests of what that build adds: combining, the antenna inputs and mask.
TOP_LARGE_REPEATS :=

# Register tests
$(eval $(call top_run,regs,small,test_top_regs,.))
$(eval $(call top_run,regs,large,test_top_regs,.))

# Packets on normal traffic, then drop, disable and reset, then the stall bound
$(eval $(call top_run,packets,small,test_top_packets,^(?!.*(stall|enable_cleared|reset_mid))))
$(eval $(call top_run,errors,small,test_top_packets,long_stall|enable_cleared|reset_mid))
$(eval $(call top_run,rearm,small,test_top_rearm,.))
$(eval $(call top_run,stall,small,test_top_packets,stated_bound_cp64))
$(eval $(call top_run,stall-cp128,small,test_top_packets,stated_bound_cp128))

# Split on the large build, which simulates at half the speed, to keep each run near three minutes
$(eval $(call top_run,packets,large,test_top_packets,harness|single_packet|input_counters|back_to_back))
$(eval $(call top_run,packets-gaps,large,test_top_packets,input_gaps|refused_commit))
$(eval $(call top_run,drop,large,test_top_packets,long_stall,TOP_LARGE_REPEATS))
$(eval $(call top_run,disable,large,test_top_packets,enable_cleared,TOP_LARGE_REPEATS))
$(eval $(call top_run,reset,large,test_top_packets,reset_mid,TOP_LARGE_REPEATS))
$(eval $(call top_run,stall-bound-cp64-visible,large,test_top_packets,stall_at_stated_bound_cp64_visible,TOP_LARGE_REPEATS))
$(eval $(call top_run,stall-past-cp64-visible,large,test_top_packets,stall_past_stated_bound_cp64_visible,TOP_LARGE_REPEATS))
$(eval $(call top_run,stall-bound-cp64-tvalid,large,test_top_packets,stall_at_stated_bound_cp64_first_tvalid,TOP_LARGE_REPEATS))
$(eval $(call top_run,stall-past-cp64-tvalid,large,test_top_packets,stall_past_stated_bound_cp64_first_tvalid,TOP_LARGE_REPEATS))
$(eval $(call top_run,stall-bound-cp128-visible,large,test_top_packets,stall_at_stated_bound_cp128_visible,TOP_LARGE_REPEATS))
$(eval $(call top_run,stall-past-cp128-visible,large,test_top_packets,stall_past_stated_bound_cp128_visible,TOP_LARGE_REPEATS))
$(eval $(call top_run,stall-bound-cp128-tvalid,large,test_top_packets,stall_at_stated_bound_cp128_first_tvalid,TOP_LARGE_REPEATS))
$(eval $(call top_run,stall-past-cp128-tvalid,large,test_top_packets,stall_past_stated_bound_cp128_first_tvalid,TOP_LARGE_REPEATS))

# One 30 dB 64-QAM packet of each EVM profile at the register reset settings, back-to-back
# packets with their own smoothing settings, and a four-antenna packet on the dense profile
$(eval $(call top_run,evm,small,test_top_evm,evm_(awgn|short|indoor|dense|smoothing_back_to_back)$$$$))
$(eval $(call top_run,evm,large,test_top_evm,evm_dense_antennas))
$(eval $(call top_run,corners,small,test_top_corners,.))

# Dead, stuck and overdriven antennas, the mask and valid disagreement
$(eval $(call top_run,dead,large,test_top_antennas,dead_antenna))
$(eval $(call top_run,stuck,large,test_top_antennas,stuck_antenna))
$(eval $(call top_run,mask,large,test_top_antennas,antenna_mask_(change|one)))
$(eval $(call top_run,inputs,large,test_top_antennas,saturated|valid_mismatch))
$(eval $(call top_run,antenna-reset,large,test_top_antennas,reset_mid,TOP_LARGE_REPEATS))

# Input gaps around each acquisition step, slips followed by NCO corrections
$(eval $(call top_run,gaps,small,test_top_gaps,gaps_in_short|gaps_in_ls1))
$(eval $(call top_run,gaps-steps,small,test_top_gaps,gaps_in_ls2|gaps_across_timing))
$(eval $(call top_run,gaps-b2b,small,test_top_gaps,gaps_between|reset_mid))
$(eval $(call top_run,gaps-slips,small,test_top_gaps,gaps_across_pilot|gaps_across_slip))
$(eval $(call top_run,slips,small,test_top_gaps,slip_late|slip_early|slip_and))
$(eval $(call top_run,gaps-short,large,test_top_gaps,gaps_in_short,TOP_LARGE_REPEATS))
$(eval $(call top_run,gaps-ls1,large,test_top_gaps,gaps_in_ls1,TOP_LARGE_REPEATS))
$(eval $(call top_run,gaps-ls2,large,test_top_gaps,gaps_in_ls2,TOP_LARGE_REPEATS))
$(eval $(call top_run,gaps-decision,large,test_top_gaps,gaps_across_timing,TOP_LARGE_REPEATS))
$(eval $(call top_run,gaps-correction,large,test_top_gaps,gaps_across_pilot,TOP_LARGE_REPEATS))
$(eval $(call top_run,gaps-slip,large,test_top_gaps,gaps_across_slip,TOP_LARGE_REPEATS))
$(eval $(call top_run,gaps-b2b,large,test_top_gaps,gaps_between,TOP_LARGE_REPEATS))
$(eval $(call top_run,slip-late,large,test_top_gaps,slip_late,TOP_LARGE_REPEATS))
$(eval $(call top_run,slip-early,large,test_top_gaps,slip_early,TOP_LARGE_REPEATS))
$(eval $(call top_run,gaps-reset,large,test_top_gaps,reset_mid,TOP_LARGE_REPEATS))

# Acquisition corners: a trigger late in the short section, a held tone before a packet
$(eval $(call top_run,late-trigger,small,test_top_acquisition,late_trigger))
$(eval $(call top_run,tone,small,test_top_acquisition,tone_))

# ENABLE cleared and set around detector events and windows in flight, with a dense subset of each sweep
$(eval $(call top_run,enable,small,test_top_enable,.))
$(eval $(call top_run,enable,large,test_top_enable,.,TOP_LARGE_REPEATS))

# Table writes in the drain after a disable, refused, then made after the drain for the next packet
$(eval $(call top_run,drain-tables,small,test_top_drain_tables,.))

# Every sweep offset, 72 points against the 21 of the CI run, so it runs outside CI
.PHONY: test-top-enable-full-small
test-top-enable-full-small:
	$(SIM_RUN) --name top_enable_full_small $(TOP_small) --test-module test_top_enable \
	  --env 'COCOTB_TEST_FILTER=sweep' --env CK_ENABLE_SWEEP=full --plusarg top_dir=$(abspath $(BUILD))/sim/top_enable_full_small

# Saturation of masked antennas and valid disagreement while disabled
$(eval $(call top_run,inputs-masked,large,test_top_inputs_rules,saturation_masked))
$(eval $(call top_run,inputs-disabled,large,test_top_inputs_rules,valid_mismatch_only))

# Alignment buffer capacity at the worst accepted timing settings: three early slips in CI, then 76 in a
# 462-symbol packet that runs for about 30 minutes outside CI
CAPACITY_RUN = $(SIM_RUN) $(TOP_small) --test-module test_top_capacity --env COCOTB_TEST_FILTER=capacity_worst_case
test-top-capacity-small:
	$(CAPACITY_RUN) --name top_capacity_small --env CK_CAPACITY_SLIPS=3 --plusarg top_dir=$(abspath $(BUILD))/sim/top_capacity_small
TESTS += test-top-capacity-small

.PHONY: test-top-capacity-full-small
test-top-capacity-full-small:
	$(CAPACITY_RUN) --name top_capacity_full_small --env CK_CAPACITY_SLIPS=76 --plusarg top_dir=$(abspath $(BUILD))/sim/top_capacity_full_small

# Alignment overrun: a 680-symbol packet whose slips hold issues is cut after about 110 of them, then a short
# packet is received. About 200,000 cycles, so it runs outside CI.
.PHONY: test-top-overrun-full-small
test-top-overrun-full-small:
	$(SIM_RUN) --name top_overrun_full_small $(TOP_small) --test-module test_top_overrun \
	  --plusarg top_dir=$(abspath $(BUILD))/sim/top_overrun_full_small

.PHONY: test-top-large-repeats $(TOP_LARGE_REPEATS)
test-top-large-repeats: $(TOP_LARGE_REPEATS)

# Random packet sequences with settings committed between packets, one named seed per build in CI,
# and on the one-antenna build the commits placed against a detection's cycle
RANDOM_RUN = $(SIM_RUN) --test-module test_top_random --env COCOTB_TEST_FILTER=random_sequences
test-top-random-commits-small:
	$(SIM_RUN) --test-module test_top_random --name top_random_commits_small $(TOP_small) \
	  --env 'COCOTB_TEST_FILTER=random_sequences|commit_in_detection_cycle|commit_one_cycle_before_detection' \
	  --env CK_RANDOM_SEEDS=ci-small-1 --env CK_RANDOM_PACKETS=3 --plusarg top_dir=$(abspath $(BUILD))/sim/top_random_commits_small

# The four-antenna seed has two packets of one data symbol, because three took over two minutes of CPU.
# It changes the mask from 0xc to 0xf between packets that follow with no gap.
test-top-random-commits-large:
	$(RANDOM_RUN) --name top_random_commits_large $(TOP_large) --env CK_RANDOM_SEEDS=ci-large-2 --env CK_RANDOM_PACKETS=2 \
	  --env CK_RANDOM_DATA=1 --plusarg top_dir=$(abspath $(BUILD))/sim/top_random_commits_large
TESTS += test-top-random-commits-small test-top-random-commits-large

# Named cases cut from failing seeds. They take a minute or more each in the simulator, so they run
# outside CI, beside the full random run.
test-top-random-cases-small:
	$(SIM_RUN) --test-module test_top_random --env 'COCOTB_TEST_FILTER=freeze_and_false_trigger_in_one_pair' \
	  --name top_random_cases_small $(TOP_small) --plusarg top_dir=$(abspath $(BUILD))/sim/top_random_cases_small
test-top-random-cases-large:
	$(SIM_RUN) --test-module test_top_random --env 'COCOTB_TEST_FILTER=mask_change_then_detection_across_rearm' \
	  --name top_random_cases_large $(TOP_large) --plusarg top_dir=$(abspath $(BUILD))/sim/top_random_cases_large

# Many seeds outside CI, RANDOM_SEEDS_PER_RUN seeds to a run, the runs in parallel under make -j
RANDOM_RUNS ?= 8
RANDOM_SEEDS_PER_RUN ?= 4
RANDOM_FULL_RUNS := $(foreach build,$(BUILDS),$(foreach run,$(shell seq 1 $(RANDOM_RUNS)),test-top-random-full-$(build)-$(run)))
random_seeds = $(subst $(space),$(comma),$(foreach n,$(shell seq 1 $(RANDOM_SEEDS_PER_RUN)),$(1)-$(2)-$(n)))
comma := ,
space := $(subst ,, )

# Packets of up to 12 data symbols, long enough for the estimator's correction to land and for slips
RANDOM_LONG_RUNS ?= 2
RANDOM_LONG_DATA := 12
RANDOM_FULL_LONG_RUNS := $(foreach build,$(BUILDS),$(foreach run,$(shell seq 1 $(RANDOM_LONG_RUNS)),test-top-random-long-$(build)-$(run)))

.PHONY: test-top-random-full test-top-random-cases-small test-top-random-cases-large $(RANDOM_FULL_RUNS) $(RANDOM_FULL_LONG_RUNS)
test-top-random-full: $(RANDOM_FULL_RUNS) $(RANDOM_FULL_LONG_RUNS) test-top-random-cases-small test-top-random-cases-large
$(RANDOM_FULL_RUNS): test-top-random-full-%:
	$(RANDOM_RUN) --name top_random_full_$(subst -,_,$*) $(TOP_$(firstword $(subst -, ,$*))) \
	  --env CK_RANDOM_SEEDS=$(call random_seeds,$(firstword $(subst -, ,$*)),$(lastword $(subst -, ,$*))) \
	  --plusarg top_dir=$(abspath $(BUILD))/sim/top_random_full_$(subst -,_,$*)
$(RANDOM_FULL_LONG_RUNS): test-top-random-long-%:
	$(RANDOM_RUN) --name top_random_long_$(subst -,_,$*) $(TOP_$(firstword $(subst -, ,$*))) \
	  --env CK_RANDOM_SEEDS=$(call random_seeds,long-$(firstword $(subst -, ,$*)),$(lastword $(subst -, ,$*))) \
	  --env CK_RANDOM_DATA=$(RANDOM_LONG_DATA) --plusarg top_dir=$(abspath $(BUILD))/sim/top_random_long_$(subst -,_,$*)

# The one-antenna runs of the full set under Verilator, with the model of make coverage-rtl, several
# times faster than the simulator
RANDOM_VERILATOR_RUN = $(PYTHON) scripts/coverage_sim.py --build $(abspath $(COVERAGE_BUILD))/sim \
  --models $(abspath $(COVERAGE_BUILD))/models --runtime $(abspath $(COVERAGE_BUILD))/runtime
.PHONY: test-top-random-full-verilator
test-top-random-full-verilator:
	$(MAKE) BUILD=$(COVERAGE_BUILD) SIM_RUN='$(RANDOM_VERILATOR_RUN)' \
	  $(filter test-top-random-full-small-% test-top-random-long-small-%,$(RANDOM_FULL_RUNS) $(RANDOM_FULL_LONG_RUNS))

# Gain strobes at short detector settings: a trigger abandoned within its pair, a false trigger and a new
# trigger in one pair, one-symbol packets at PLATEAU_HOLD 1, and every PLATEAU_HOLD and ACC_LEN up to 3 with
# one seed each. The four-antenna repeat and the run with four seeds per setting are outside CI.
STROBES_NAMED := hold2_abandon_then_trigger|hold1_false_then_trigger|hold1_packets_keep_detecting
$(eval $(call top_run,strobes,small,test_top_strobes,$(STROBES_NAMED)))
$(eval $(call top_run,strobes-short,small,test_top_strobes,strobes_every_short_setting))
$(eval $(call top_run,strobes,large,test_top_strobes,.,TOP_LARGE_REPEATS))

.PHONY: test-top-strobes-full-small
test-top-strobes-full-small:
	$(SIM_RUN) --name top_strobes_full_small $(TOP_small) --test-module test_top_strobes --env CK_STROBE_SHORT_SEEDS=4 \
	  --plusarg top_dir=$(abspath $(BUILD))/sim/top_strobes_full_small
