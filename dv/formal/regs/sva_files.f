rtl/ck_pkg.sv
rtl/ck_regs.sv
dv/formal/regs/ck_regs_sva.sv
dv/formal/regs/ck_regs_sva_tb.sv
