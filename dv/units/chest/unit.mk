TESTS += test-chest
test-chest:
	$(SIM_RUN) --name chest --top ck_chest_tb -f dv/units/chest/files.f --test-module test_chest --pythonpath dv/units/chest --pythonpath dv/model --plusarg chest_dir=$(BUILD)/sim/chest --env CHEST_NUM_ANT=1
	$(SIM_RUN) --name chest_large --top ck_chest_tb -f dv/units/chest/files.f --define CK_NUM_ANT=4 --test-module test_chest --pythonpath dv/units/chest --pythonpath dv/model --plusarg chest_dir=$(BUILD)/sim/chest_large --env CHEST_NUM_ANT=4
	$(SIM_RUN) --name chest_random --top ck_chest_tb -f dv/units/chest/files.f --define CK_NUM_ANT=4 --test-module test_chest --pythonpath dv/units/chest --pythonpath dv/model --plusarg chest_dir=$(BUILD)/sim/chest_random --env CHEST_NUM_ANT=4 --random-state 23 --random-state-module ck_chest
	$(SIM_RUN) --name bin_store_random --top ck_chest_tb -f dv/units/chest/files.f --test-module test_chest --pythonpath dv/units/chest --pythonpath dv/model --plusarg chest_dir=$(BUILD)/sim/bin_store_random --env CHEST_NUM_ANT=1 --random-state 29 --random-state-module ck_bin_store
