# Formal proofs and their simulation checkers

FORMAL_BUILD ?= $(BUILD)/formal
FORMAL_JOBS ?= $(shell nproc)
FORMAL_TIMEOUT ?= 3600
FORMAL_PROOFS := \
  dv/formal/out_buffer/out_buffer.sby \
  dv/formal/out_buffer/out_buffer_s4.sby \
  dv/formal/framer/framer.sby \
  dv/formal/framer/framer_slip.sby \
  dv/formal/framer/framer_slip_full.sby \
  dv/formal/regs/regs.sby \
  dv/formal/regs/regs_pilots.sby \
  dv/formal/regs/regs_tables.sby

FORMAL_SVA_TESTS := formal-sva-out-buffer formal-sva-framer formal-sva-regs

.PHONY: formal formal-sva $(FORMAL_SVA_TESTS)

# Prove every property, failing on any that is refuted or left undecided
formal:
	$(PYTHON) dv/formal/run_proofs.py --build $(FORMAL_BUILD) --jobs $(FORMAL_JOBS) \
	  --timeout $(FORMAL_TIMEOUT) $(FORMAL_PROOFS)

# Run the proofs that are still open at their size (outside CI)
FORMAL_OPEN := dv/formal/regs/regs_taps.sby

.PHONY: formal-open
formal-open:
	$(PYTHON) dv/formal/run_proofs.py --build $(FORMAL_BUILD) --jobs $(FORMAL_JOBS) \
	  --timeout $(FORMAL_TIMEOUT) $(FORMAL_OPEN)

# Run the same properties as concurrent assertions in simulation
formal-sva: $(FORMAL_SVA_TESTS)

formal-sva-out-buffer:
	$(SIM_RUN) --name formal_sva_out_buffer --top ck_out_buffer_sva_tb -f dv/formal/out_buffer/sva_files.f --incdir dv/formal/out_buffer

formal-sva-framer:
	$(SIM_RUN) --name formal_sva_framer --top ck_framer_sva_tb -f dv/formal/framer/sva_files.f --incdir dv/formal/framer

formal-sva-regs:
	$(SIM_RUN) --name formal_sva_regs --top ck_regs_sva_tb -f dv/formal/regs/sva_files.f --incdir dv/formal/regs
