TESTS += test-regs
test-regs:
	$(SIM_RUN) --name regs --top ck_regs_tb -f dv/units/regs/files.f --test-module test_regs --pythonpath dv/units/regs --pythonpath dv/lib --pythonpath dv/model
