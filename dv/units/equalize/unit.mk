TESTS += test-equalize

# Equalizer and combiner: four antennas, one antenna with a slower channel
# port, and four antennas from a random initial state
test-equalize:
	$(SIM_RUN) --name equalize --top ck_equalize_tb -f dv/units/equalize/files.f --test-module test_equalize --pythonpath dv/units/equalize --pythonpath dv/model --plusarg equalize_dir=$(abspath $(BUILD))/sim/equalize
	$(SIM_RUN) --name equalize_small --top ck_equalize_small_tb -f dv/units/equalize/files.f --test-module test_equalize --pythonpath dv/units/equalize --pythonpath dv/model --plusarg equalize_dir=$(abspath $(BUILD))/sim/equalize_small --env CK_EQ_NUM_ANT=1 --env CK_EQ_CH_RD_LATENCY=3
	$(SIM_RUN) --name equalize_random --top ck_equalize_tb -f dv/units/equalize/files.f --test-module test_equalize --pythonpath dv/units/equalize --pythonpath dv/model --plusarg equalize_dir=$(abspath $(BUILD))/sim/equalize_random --random-state 7 --random-state-module ck_equalize
