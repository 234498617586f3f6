# Tool commands for the make targets

SIM_RUN := $(PYTHON) tools/sim.py --build $(BUILD)/sim

ELAB_CMD = gatesyn lint --top ck_ofdm_rx --rules chip --no-latches --portable -f
