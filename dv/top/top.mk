TESTS += test-top-regs-small test-top-regs-large test-top-packets-small test-top-errors-small test-top-stall-small

# Receiver top level through its ports, on the small and large builds
TOP_TB := --top ck_ofdm_rx_tb --src dv/top/ck_ofdm_rx_tb.sv --pythonpath dv/top --pythonpath dv/lib --pythonpath dv/model
TOP_MACROS := $(if $(wildcard dv/lib/macros.f),-f dv/lib/macros.f)
TOP_SMALL := -f rtl/ck_ofdm_rx_small.f $(TOP_MACROS) $(TOP_TB) --env CK_NUM_ANT=1
TOP_LARGE := -f rtl/ck_ofdm_rx_large.f $(TOP_MACROS) $(TOP_TB) --env CK_NUM_ANT=4

test-top-regs-small:
	$(SIM_RUN) --name top_regs_small $(TOP_SMALL) --test-module test_top_regs --plusarg top_dir=$(abspath $(BUILD))/sim/top_regs_small

test-top-regs-large:
	$(SIM_RUN) --name top_regs_large $(TOP_LARGE) --test-module test_top_regs --plusarg top_dir=$(abspath $(BUILD))/sim/top_regs_large

# Packets through the whole receiver, compared with the reference model
test-top-packets-small:
	$(SIM_RUN) --name top_packets_small $(TOP_SMALL) --test-module test_top_packets --env 'COCOTB_TEST_FILTER=^(?!.*(stall|enable_cleared|reset_mid))' --plusarg top_dir=$(abspath $(BUILD))/sim/top_packets_small

# Drop, disable and reset in mid-packet, split off to keep each run near two minutes
test-top-errors-small:
	$(SIM_RUN) --name top_errors_small $(TOP_SMALL) --test-module test_top_packets --env 'COCOTB_TEST_FILTER=long_stall|enable_cleared|reset_mid' --plusarg top_dir=$(abspath $(BUILD))/sim/top_errors_small

# Stalls at the stated bound and one cycle past it
test-top-stall-small:
	$(SIM_RUN) --name top_stall_small $(TOP_SMALL) --test-module test_top_packets --env 'COCOTB_TEST_FILTER=stall_at_stated_bound' --plusarg top_dir=$(abspath $(BUILD))/sim/top_stall_small
