# package:

[tasks]
no_ready_in_reset
ready_in_access
access_completes
refused_commit_keeps_set
set_changes_on_commit
committed_fields
table_write_refused
table_write_accepted

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-assertions ck_pkg_formal.sv ck_regs_pkg.sv ck_regs_settings.sv ck_regs_tables.sv ck_regs_report.sv ck_regs.sv --top ck_regs
read_slang ck_pkg_formal.sv ck_regs_formal.sv --top ck_regs_formal
prep -top ck_regs_formal
chtype -map $shiftx $shift
no_ready_in_reset: chformal -assert -remove c:* c:no_ready_in_reset %d
ready_in_access: chformal -assert -remove c:* c:ready_in_access %d
access_completes: chformal -assert -remove c:* c:access_completes %d
refused_commit_keeps_set: chformal -assert -remove c:* c:refused_commit_keeps_set %d
set_changes_on_commit: chformal -assert -remove c:* c:set_changes_on_commit %d
committed_fields: chformal -assert -remove c:* c:committed_fields %d
table_write_refused: chformal -assert -remove c:* c:table_write_refused %d
table_write_accepted: chformal -assert -remove c:* c:table_write_accepted %d

[files]
rtl/ck_regs_pkg.sv
rtl/ck_regs_settings.sv
rtl/ck_regs_tables.sv
rtl/ck_regs_report.sv
rtl/ck_regs.sv
dv/formal/regs/ck_regs_formal.sv
dv/formal/regs/ck_regs_shadow.svh
