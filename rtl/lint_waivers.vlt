`verilator_config

// The register packers and field merges read one field group of a struct or word each
lint_off -rule UNUSEDSIGNAL -file "*/ck_regs_*.sv" -match "*function variable*"
lint_off -rule UNUSEDSIGNAL -file "*/ck_regs_*.sv" -match "*'value'*"

// PPROT is ignored by the register file
lint_off -rule UNUSEDSIGNAL -file "*/ck_regs.sv" -match "*'apb_req'[2:0]*"

// Package constants serve every unit; a single unit or build reads only some
lint_off -rule UNUSEDPARAM -file "*/ck_pkg.sv"

// The reset is also read by the assertions' disable condition
lint_off -rule SYNCASYNCNET -file "*.sv" -match "*rst_n*"

// The small build reads one bit of the four-bit antenna mask
lint_off -rule UNUSEDSIGNAL -file "*/ck_ofdm_rx.sv" -match "*'active_mask'*"

// The trigger index, of which the sequencer reads the sample bit, and the strongest
// LS1 path are unit outputs for their own tests
lint_off -rule UNUSEDSIGNAL -file "*/ck_ofdm_rx.sv" -match "*'det_trig_sidx'*"
lint_off -rule UNUSEDSIGNAL -file "*/ck_ofdm_rx.sv" -match "*'dec_p1'*"

// The set choice keeps the top bits of each square and drops the rest
lint_off -rule UNUSEDSIGNAL -file "*/ck_chest_spread.sv" -match "*'near_mag'*"
lint_off -rule UNUSEDSIGNAL -file "*/ck_chest_spread.sv" -match "*'fraction_sq'*"
