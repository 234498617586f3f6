TESTS += test-detect
test-detect:
	$(SIM_RUN) --name detect --top ck_detect_tb -f dv/units/detect/files.f --test-module test_detect --pythonpath dv/units/detect --pythonpath dv/lib --pythonpath dv/model --plusarg ck_dir=$(BUILD)/sim/detect
	$(SIM_RUN) --name detect_large --top ck_detect_tb -f dv/units/detect/files.f --define CK_NUM_ANT=4 --env CK_NUM_ANT=4 --env "COCOTB_TEST_FILTER=packet_in_noise|false_triggers_then_packet|short_counts|saturated_input|coarse_frequency_target_in_model" --test-module test_detect --pythonpath dv/units/detect --pythonpath dv/lib --pythonpath dv/model --plusarg ck_dir=$(BUILD)/sim/detect_large

