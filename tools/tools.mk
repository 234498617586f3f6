# Tool commands for the make targets

SIM_RUN := $(PYTHON) tools/sim.py --build $(BUILD)/sim

ELAB_CMD = gatesyn lint --top ck_ofdm_rx --rules chip --no-latches --portable $(foreach model,$(shell cat dv/lib/macros.f),--ours $(model)) -f

# Slow-corner libraries for synthesis, cells first and macros last
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS := $(foreach group,AO INVBUF OA SEQ SIMPLE,$(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_$(group)_RVT_SS_nldm_*.lib*))
ASAP7_MACRO_LIBS = $(foreach macro,$(CK_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
SYNTH_THREADS ?= $(shell nproc)
SYNTH_CMD = CK_SYNTH_LIBS="$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)" CK_SYNTH_THREADS=$(SYNTH_THREADS) gatesyn tools/synth.tcl

# Cell models of a synthesized netlist in the simulator
# The cells run without their timing paths and checks, from unknown state,
# on two threads, because the small build's netlist runs a few hundred times
# slower than its RTL.
ASAP7_CELL_MODEL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_CELL_MODELS := $(sort $(wildcard $(ASAP7_CELL_MODEL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(ASAP7_CELL_MODEL_DIR)/empty.v
GATE_SIM_ARGS = -nospecify --threads 2 $(foreach model,$(ASAP7_CELL_MODELS),-v $(model))

# Router that runs the layout flow's stages in place of OpenROAD
PNR_EXE := $(shell command -v laypnr)

# Router hook for the layout flow
# Port delays on a virtual clock follow the arrival of the block's own tree.
PNR_SETTINGS = POST_FLOORPLAN_TCL=$(abspath tools/pnr_floorplan_hook.tcl)

# Equivalence of a unit's netlists with its RTL, at the slow corner's cells
EQUIV_CMD = CK_EQUIV_LIBS="$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)" tools/equiv.sh
