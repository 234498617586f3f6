TESTS += test-cut-end

# Cut packet end ahead of the symbol buffer, with the symbol buffer it drives
test-cut-end:
	$(SIM_RUN) --name cut_end --top ck_cut_end_tb -f dv/units/cut_end/files.f --test-module test_cut_end --pythonpath dv/units/cut_end
