TESTS += test-out-buffer
test-out-buffer:
	$(SIM_RUN) --name out_buffer --top ck_out_buffer_tb -f dv/units/out_buffer/files.f --test-module test_out_buffer --pythonpath dv/units/out_buffer --pythonpath dv/lib --pythonpath dv/model --plusarg ck_dir=$(abspath $(BUILD))/sim/out_buffer
	$(SIM_RUN) --name out_buffer_random_state --top ck_out_buffer_tb -f dv/units/out_buffer/files.f --test-module test_out_buffer --pythonpath dv/units/out_buffer --pythonpath dv/lib --pythonpath dv/model --plusarg ck_dir=$(abspath $(BUILD))/sim/out_buffer_random_state --random-state 7 --random-state-module ck_out_buffer
