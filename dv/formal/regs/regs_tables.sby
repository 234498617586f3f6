# package: SHORT_LEN=16 FFT_N=32 USED_HALF=12 NUM_PILOTS=4

[tasks]
tables_frozen

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-assertions ck_pkg_formal.sv ck_regs_pkg.sv ck_regs_settings.sv ck_regs_tables.sv ck_regs_report.sv ck_regs.sv --top ck_regs
read_slang ck_pkg_formal.sv ck_regs_formal.sv --top ck_regs_formal
prep -top ck_regs_formal
chtype -map $shiftx $shift
chformal -assert -remove c:* c:tables_frozen %d

[files]
rtl/ck_regs_pkg.sv
rtl/ck_regs_settings.sv
rtl/ck_regs_tables.sv
rtl/ck_regs_report.sv
rtl/ck_regs.sv
dv/formal/regs/ck_regs_formal.sv
dv/formal/regs/ck_regs_shadow.svh
