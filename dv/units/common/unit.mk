TESTS += test-common
test-common:
	$(PYTHON) scripts/gen_sine_rom.py --check
	$(SIM_RUN) --name common --top ck_common_tb -f dv/units/common/files.f --test-module test_common --pythonpath dv/units/common --pythonpath dv/lib --pythonpath scripts --plusarg ck_dir=$(abspath $(BUILD))/sim/common
