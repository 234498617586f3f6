rtl/ck_pkg.sv
rtl/ck_regs.sv
dv/units/regs/ck_regs_tb.sv
