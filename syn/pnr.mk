# Place and route of one build (outside CI)

PNR_BUILD ?= small
PNR_STAGE ?= finish
PNR_TOP ?= $(TOP)
PNR_NETLIST ?= $(abspath $(BUILD))/synth/$(PNR_BUILD)/$(TOP).v
PNR_HOME ?= $(abspath $(BUILD))/pnr/$(PNR_BUILD)
PNR_RESULTS = $(PNR_HOME)/results/asap7/$(PNR_TOP)_$(PNR_BUILD)/base
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(PNR_HOME) FLOW_VARIANT=base OPENROAD_EXE=$(PNR_EXE) $(PNR_SETTINGS) CK_BUILD=$(PNR_BUILD) CK_TOP=$(PNR_TOP) CK_NETLIST=$(PNR_NETLIST)

.PHONY: pnr

# Lay out the synthesized netlist up to PNR_STAGE and report it
# The flow would synthesize again on every call, so the netlist and SDC are
# placed as its synthesis results and marked old with -o. A changed netlist,
# SDC, config or macro script clears the earlier layout instead, since the
# flow does not track them.
pnr:
	@test -n "$(PNR_EXE)" || { echo "pnr: the router is not installed"; exit 1; }
	@test -f $(PNR_NETLIST) || { echo "pnr: $(PNR_NETLIST) is missing, run make synth SYNTH_BUILDS=$(PNR_BUILD)"; exit 1; }
	@mkdir -p $(PNR_RESULTS)
	@if ! cmp -s $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v || ! cmp -s syn/ck_ofdm_rx.sdc $(PNR_RESULTS)/1_2_yosys.sdc \
	  || ! cmp -s syn/config.mk $(PNR_HOME)/config.mk \
	  || ! cmp -s syn/macro_place.tcl $(PNR_HOME)/macro_place.tcl || ! cmp -s syn/macro_keepout.tcl $(PNR_HOME)/macro_keepout.tcl; then \
	  echo "pnr: new netlist, constraints or settings, starting from the floorplan"; \
	  rm -rf $(PNR_HOME); \
	  mkdir -p $(PNR_RESULTS); \
	  cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v; \
	  cp syn/ck_ofdm_rx.sdc $(PNR_RESULTS)/1_2_yosys.sdc; \
	  cp syn/config.mk syn/macro_place.tcl syn/macro_keepout.tcl $(PNR_HOME)/; \
	fi
	@echo "pnr: $(PNR_TOP) of the $(PNR_BUILD) build up to $(PNR_STAGE)"
	@start=$$(date +%s); \
	$(PNR_FLOW) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc $(PNR_STAGE) > $(PNR_HOME)/flow_$(PNR_STAGE).log 2>&1; \
	status=$$?; \
	echo "pnr: flow took $$(( $$(date +%s) - start )) s, log in $(PNR_HOME)/flow_$(PNR_STAGE).log"; \
	if [ $$status -ne 0 ]; then tail -n 30 $(PNR_HOME)/flow_$(PNR_STAGE).log; echo "pnr: $(PNR_STAGE) failed"; exit 1; fi
	$(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/pnr_report.tcl) RUN_LOG_NAME_STEM=ck_report CK_STAGE=$(PNR_STAGE)

# Prove a unit's synthesized and routed netlists equal to its RTL (outside CI)
# The unit is synthesized and laid out alone from the same settings, because
# the layout of the whole receiver is flat. Its layout checks count too, and
# a layout flow that stops after routing still reports its routed stage. The
# unit comes from the file list of PNR_BUILD, so its sizes follow that build.
EQUIV_HOME = $(abspath $(BUILD))/equiv/$(PNR_BUILD)/$*
EQUIV_PNR_HOME = $(abspath $(BUILD))/pnr/$(PNR_BUILD)_$*
EQUIV_RESULTS = $(EQUIV_PNR_HOME)/results/asap7/ck_$*_$(PNR_BUILD)/base

# Call the layout through a variable, so that make -n prints the recipe line
# that runs it instead of running the line with its proofs.
EQUIV_PNR = $(MAKE) --no-print-directory pnr PNR_TOP=ck_$* PNR_NETLIST=$(EQUIV_HOME)/in/ck_$*.v PNR_HOME=$(EQUIV_PNR_HOME)

equiv-%:
	@mkdir -p $(EQUIV_HOME)/in
	@echo "equiv: synthesizing ck_$* of the $(PNR_BUILD) build with its stages"
	@CK_SYNTH_STAGES=$(EQUIV_HOME)/in/stages $(SYNTH_CMD) ck_$* rtl/$(TOP)_$(PNR_BUILD).f syn/ck_ofdm_rx.sdc $(EQUIV_HOME)/in > $(EQUIV_HOME)/synth.log 2>&1 || \
	  { tail -n 20 $(EQUIV_HOME)/synth.log; echo "equiv: synthesis of ck_$* failed"; exit 1; }
	@echo "equiv: laying out ck_$*"
	@layout=0; \
	$(EQUIV_PNR) || layout=1; \
	if [ $$layout -ne 0 ] && [ -f $(EQUIV_RESULTS)/5_route.odb ] && grep -q '^make.*\*\*\*' $(EQUIV_PNR_HOME)/flow_finish.log; then \
	  echo "equiv: the layout flow of ck_$* stopped after routing, reporting the routed stage"; \
	  $(EQUIV_PNR) PNR_STAGE=route || true; \
	fi; \
	test -f $(EQUIV_RESULTS)/6_final.v || { echo "equiv: no routed netlist of ck_$*"; exit 1; }; \
	cp $(EQUIV_RESULTS)/6_final.v $(EQUIV_HOME)/in/ck_$*_routed.v; \
	$(EQUIV_CMD) ck_$* rtl/$(TOP)_$(PNR_BUILD).f $(EQUIV_HOME) ck_$*.v ck_$*_routed.v || exit 1; \
	if [ $$layout -ne 0 ]; then echo "equiv: ck_$* is equivalent, but its layout checks failed"; exit 1; fi

# Prove the whole build's synthesized and routed netlists equal to its RTL (outside CI)
# Both netlists are the ones that make pnr laid out and routed. The build is
# synthesized once more only for the stages that guide the checker, because
# make synth does not keep them. The checker believes nothing in the stages,
# so a synthesis run that came out different only slows the proof.
EQUIV_TOP_HOME = $(abspath $(BUILD))/equiv/$(PNR_BUILD)/top

.PHONY: equiv-top

equiv-top:
	@test -f $(PNR_RESULTS)/6_final.v || { echo "equiv: no routed netlist in $(PNR_RESULTS), run make pnr PNR_BUILD=$(PNR_BUILD)"; exit 1; }
	@rm -rf $(EQUIV_TOP_HOME)
	@mkdir -p $(EQUIV_TOP_HOME)/in
	@echo "equiv: synthesizing the $(PNR_BUILD) build with its stages"
	@CK_SYNTH_STAGES=$(EQUIV_TOP_HOME)/in/stages $(SYNTH_CMD) $(TOP) rtl/$(TOP)_$(PNR_BUILD).f syn/ck_ofdm_rx.sdc $(EQUIV_TOP_HOME)/synth > $(EQUIV_TOP_HOME)/synth.log 2>&1 || \
	  { tail -n 20 $(EQUIV_TOP_HOME)/synth.log; echo "equiv: synthesis of the $(PNR_BUILD) build failed"; exit 1; }
	@if cmp -s $(EQUIV_TOP_HOME)/synth/$(TOP).v $(PNR_RESULTS)/1_2_yosys.v; then \
	  echo "equiv: the stages come from the netlist that was laid out"; \
	else \
	  echo "equiv: this synthesis run differs from the netlist that was laid out, so its stages guide the proof less"; \
	fi
	@cp $(PNR_RESULTS)/1_2_yosys.v $(EQUIV_TOP_HOME)/in/$(TOP).v
	@cp $(PNR_RESULTS)/6_final.v $(EQUIV_TOP_HOME)/in/$(TOP)_routed.v
	@$(EQUIV_CMD) $(TOP) rtl/$(TOP)_$(PNR_BUILD).f $(EQUIV_TOP_HOME) $(TOP).v $(TOP)_routed.v

# Units under the receiver top, smallest first
# The four antennas' FFTs are one module, so one layout of ck_fft stands for
# each of them.
CK_UNITS := cut_end out_buffer align_buffer input framer bin_store rx_ctrl derotate regs pilot_track fft equalize chest detect timing
PNR_UNITS ?= $(CK_UNITS)
UNITS_LOG = $(abspath $(BUILD))/units/$(PNR_BUILD)

.PHONY: pnr-units

# Lay out and prove each unit of PNR_BUILD in turn, then list every result
# A unit that fails does not stop the others. Each unit's whole output stays
# in its own log, and its layout figures and proof results are repeated at
# the end.
pnr-units:
	@mkdir -p $(UNITS_LOG)
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  echo "pnr-units: $$unit of the $(PNR_BUILD) build, log in $(UNITS_LOG)/$$unit.log"; \
	  start=$$(date +%s); \
	  if $(MAKE) --no-print-directory equiv-$$unit > $(UNITS_LOG)/$$unit.log 2>&1; then \
	    echo "pnr-units: $$unit passed in $$(( $$(date +%s) - start )) s"; \
	  else \
	    echo "pnr-units: $$unit FAILED in $$(( $$(date +%s) - start )) s"; \
	    failed="$$failed $$unit"; \
	  fi; \
	done; \
	for unit in $(PNR_UNITS); do \
	  echo "pnr-units: results of $$unit"; \
	  grep -E '^(pnr|equiv): ' $(UNITS_LOG)/$$unit.log | grep -vE '^pnr:   |^pnr: (new|ck_)|^equiv: (verdict|writing|proving|synthesizing|laying)' | sed 's/^/  /'; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr-units: failed:$$failed"; exit 1; fi; \
	echo "pnr-units: every unit of the $(PNR_BUILD) build passed"

# Count the top's own logic between the units
# Every unit is a black box but the register block, whose type parameters a
# box can't take, so it is built and kept apart. The cells left in the top
# are the logic that no unit layout holds.
# This logic is not laid out. In the large build it is 120 cells, 22 of them
# registers (make synth-glue PNR_BUILD=large), and a layout of it alone would
# need an abstract of every unit around it. Its paths start and end in the
# units, whose layouts time them through their port delays.
GLUE_HOME = $(abspath $(BUILD))/synth/$(PNR_BUILD)_glue
GLUE_BOXES = $(addprefix ck_,$(filter-out regs,$(CK_UNITS)))

.PHONY: synth-glue

synth-glue:
	@mkdir -p $(GLUE_HOME)
	@echo "synth-glue: $(TOP) of the $(PNR_BUILD) build with every unit outside the top"
	@CK_SYNTH_BLACKBOXES="$(GLUE_BOXES)" CK_SYNTH_KEEP=ck_regs $(SYNTH_CMD) $(TOP) rtl/$(TOP)_$(PNR_BUILD).f syn/ck_ofdm_rx.sdc $(GLUE_HOME) > $(GLUE_HOME)/synth.log 2>&1 || \
	  { tail -n 20 $(GLUE_HOME)/synth.log; echo "synth-glue: synthesis failed"; exit 1; }
	@awk -v top="=== $(TOP) ===" -v units=$(words $(CK_UNITS)) ' \
	  $$0 == top { inside = 1; next } \
	  /^===/ { inside = 0 } \
	  inside && $$3 ~ /_ASAP7_/ { cells += $$1; area += $$2; if ($$3 ~ /^DFF/) registers += $$1 } \
	  inside && ($$3 ~ /^ck_/ || $$4 ~ /^ck_/) { instances += $$1 } \
	  END { \
	    if (cells == 0 || instances < units) { print "synth-glue: unparsed cell report"; exit 1 } \
	    printf "synth-glue: %d cells, %d of them registers, %.3f um2, beside %d unit instances\n", cells, registers, area, instances \
	  }' $(GLUE_HOME)/cells.rpt
