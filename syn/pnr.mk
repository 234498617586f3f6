# Place and route of one build (outside CI)

PNR_BUILD ?= small
PNR_STAGE ?= finish
PNR_NETLIST = $(abspath $(BUILD))/synth/$(PNR_BUILD)/$(TOP).v
PNR_HOME = $(abspath $(BUILD))/pnr/$(PNR_BUILD)
PNR_RESULTS = $(PNR_HOME)/results/asap7/$(TOP)_$(PNR_BUILD)/base
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(PNR_HOME) FLOW_VARIANT=base OPENROAD_EXE=$(PNR_EXE) CK_BUILD=$(PNR_BUILD) CK_NETLIST=$(PNR_NETLIST)

.PHONY: pnr

# Lay out the synthesized netlist up to PNR_STAGE and report it
# The flow would synthesize again on every call, so the netlist and SDC are
# placed as its synthesis results and marked old with -o. A changed netlist
# clears the earlier layout instead.
pnr:
	@test -n "$(PNR_EXE)" || { echo "pnr: the router is not installed"; exit 1; }
	@test -f $(PNR_NETLIST) || { echo "pnr: $(PNR_NETLIST) is missing, run make synth SYNTH_BUILDS=$(PNR_BUILD)"; exit 1; }
	@mkdir -p $(PNR_RESULTS)
	@if ! cmp -s $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v || ! cmp -s syn/ck_ofdm_rx.sdc $(PNR_RESULTS)/1_2_yosys.sdc; then \
	  echo "pnr: new netlist or constraints, starting from the floorplan"; \
	  rm -rf $(PNR_HOME); \
	  mkdir -p $(PNR_RESULTS); \
	  cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v; \
	  cp syn/ck_ofdm_rx.sdc $(PNR_RESULTS)/1_2_yosys.sdc; \
	fi
	@echo "pnr: $(PNR_BUILD) up to $(PNR_STAGE)"
	@start=$$(date +%s); \
	$(PNR_FLOW) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc $(PNR_STAGE) > $(PNR_HOME)/flow.log 2>&1; \
	status=$$?; \
	echo "pnr: flow took $$(( $$(date +%s) - start )) s, log in $(PNR_HOME)/flow.log"; \
	if [ $$status -ne 0 ]; then tail -n 30 $(PNR_HOME)/flow.log; echo "pnr: $(PNR_STAGE) failed"; exit 1; fi
	$(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/pnr_report.tcl) RUN_LOG_NAME_STEM=ck_report CK_STAGE=$(PNR_STAGE)
