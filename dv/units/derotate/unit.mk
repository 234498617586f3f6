TESTS += test-derotate
test-derotate:
	$(SIM_RUN) --name derotate --top ck_derotate_tb -f dv/units/derotate/files.f --test-module test_derotate --pythonpath dv/units/derotate --pythonpath dv/lib --pythonpath dv/model --plusarg ck_dir=$(BUILD)/sim/derotate
	$(SIM_RUN) --name derotate_large --top ck_derotate_tb -f dv/units/derotate/files.f --define CK_NUM_ANT=4 --env CK_NUM_ANT=4 --test-module test_derotate --pythonpath dv/units/derotate --pythonpath dv/lib --pythonpath dv/model --plusarg ck_dir=$(BUILD)/sim/derotate_large
