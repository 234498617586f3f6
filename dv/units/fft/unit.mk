TESTS += test-fft
test-fft:
	$(PYTHON) scripts/gen_fft_twiddles.py --check
	$(SIM_RUN) --name fft --top ck_fft_tb -f dv/units/fft/files.f --test-module test_fft --pythonpath dv/units/fft --pythonpath dv/model --plusarg CK_FFT_DIR=$(abspath $(BUILD))/sim/fft
	$(SIM_RUN) --name fft_random --top ck_fft_tb -f dv/units/fft/files.f --test-module test_fft --pythonpath dv/units/fft --pythonpath dv/model --plusarg CK_FFT_DIR=$(abspath $(BUILD))/sim/fft_random --random-state 11 --random-state-module ck_fft
