rtl/ck_pkg.sv
rtl/ck_regs_pkg.sv
rtl/ck_regs_settings.sv
rtl/ck_regs_tables.sv
rtl/ck_regs_report.sv
rtl/ck_regs.sv
dv/formal/regs/ck_regs_sva.sv
dv/formal/regs/ck_regs_sva_tb.sv
