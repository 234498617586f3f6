`verilator_config

// The register packers and field merges read one field group of a struct or word each
lint_off -rule UNUSEDSIGNAL -file "*/ck_regs.sv" -match "*function variable*"
lint_off -rule UNUSEDSIGNAL -file "*/ck_regs.sv" -match "*'value'*"

// PPROT is ignored by the register file
lint_off -rule UNUSEDSIGNAL -file "*/ck_regs.sv" -match "*'apb_req'[2:0]*"

// Package constants serve every unit; a single unit or build reads only some
lint_off -rule UNUSEDPARAM -file "*/ck_pkg.sv"

// The reset is also read by the assertions' disable condition
lint_off -rule SYNCASYNCNET -file "*.sv" -match "*rst_n*"
