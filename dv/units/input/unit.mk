TESTS += test-input
test-input:
	$(SIM_RUN) --name input --top ck_input_tb -f dv/units/input/files.f --test-module test_input --pythonpath dv/units/input --plusarg ck_dir=$(BUILD)/sim/input
	$(SIM_RUN) --name input_large --top ck_input_tb -f dv/units/input/files.f --define CK_NUM_ANT=4 --env CK_NUM_ANT=4 --test-module test_input --pythonpath dv/units/input --plusarg ck_dir=$(BUILD)/sim/input_large
