# Synthesized netlist of the small build in the simulator (outside CI)

GATE_BUILD := small
GATE_NUM_ANT := 1
GATE_NETLIST = $(abspath $(BUILD))/synth/$(GATE_BUILD)/$(TOP).v
GATE_DIR = $(abspath $(BUILD))/gate
GATE_SOURCES = -f $(GATE_DIR)/cells.f -f dv/lib/macros.f --define CK_NUM_ANT=$(GATE_NUM_ANT) --src rtl/ck_pkg.sv --src $(GATE_NETLIST)

.PHONY: gate-test gate-reset gate-cells

# List the cell models and the simulator's settings for a netlist
gate-cells:
	@test -f $(GATE_NETLIST) || { echo "gate: $(GATE_NETLIST) is missing, run make synth SYNTH_BUILDS=$(GATE_BUILD)"; exit 1; }
	@test $(words $(ASAP7_CELL_MODELS)) -gt 1 || { echo "gate: no cell models found"; exit 1; }
	@for model in $(ASAP7_CELL_MODELS); do test -f $$model || { echo "gate: $$model is missing"; exit 1; }; done
	@mkdir -p $(GATE_DIR)
	@printf '%s\n' $(GATE_SIM_ARGS) > $(GATE_DIR)/cells.f
	@echo "gate: $(words $(ASAP7_CELL_MODELS)) cell model files for $(GATE_NETLIST)"

# Run the single packet test on the netlist, every beat checked against the model
gate-test: gate-cells
	$(SIM_RUN) --name gate_packet_$(GATE_BUILD) $(GATE_SOURCES) $(TOP_TB) --env CK_NUM_ANT=$(GATE_NUM_ANT) \
	  --test-module test_top_packets --env 'COCOTB_TEST_FILTER=single_packet_then_valid_low' \
	  --plusarg top_dir=$(abspath $(BUILD))/sim/gate_packet_$(GATE_BUILD)

# Start the netlist from unknown state and check its control outputs through reset
gate-reset: gate-cells
	$(SIM_RUN) --name gate_reset_$(GATE_BUILD) $(GATE_SOURCES) --top ck_gate_reset_tb --src dv/gate/ck_gate_reset_tb.sv
