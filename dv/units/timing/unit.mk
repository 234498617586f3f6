TESTS += test-timing

# Fine timing: directed cases and indoor packets on one antenna, then four antennas
TIMING_DIR = $(abspath $(BUILD))/sim/timing
TIMING_LARGE_DIR = $(abspath $(BUILD))/sim/timing_large
TIMING_PY = PYTHONPATH=dv/units/timing:dv/model $(PYTHON) dv/units/timing/timing_cases.py

test-timing:
	$(TIMING_PY) generate $(TIMING_DIR) --indoor 200
	$(SIM_RUN) --name timing --top ck_timing_tb -f dv/units/timing/files.f --plusarg CASE_DIR=$(TIMING_DIR)
	$(TIMING_PY) check $(TIMING_DIR)
	$(TIMING_PY) generate $(TIMING_LARGE_DIR) --num-ant 4 --large
	$(SIM_RUN) --name timing_large --top ck_timing_tb -f dv/units/timing/files.f --define CK_NUM_ANT=4 --plusarg CASE_DIR=$(TIMING_LARGE_DIR)
	$(TIMING_PY) check $(TIMING_LARGE_DIR)
