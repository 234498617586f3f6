TESTS += test-framer

# Alignment buffer, framer and packet sequencer, from reset and from a random start state
test-framer:
	$(SIM_RUN) --name framer --top ck_framer_tb -f dv/units/framer/files.f --test-module test_framer --pythonpath dv/units/framer --pythonpath dv/model --plusarg framer_dir=$(abspath $(BUILD))/sim/framer
	$(SIM_RUN) --name framer_random --top ck_framer_tb -f dv/units/framer/files.f --test-module test_framer --pythonpath dv/units/framer --pythonpath dv/model --plusarg framer_dir=$(abspath $(BUILD))/sim/framer_random --random-state 7
