# package: FFT_N=16 SIDX_W=6 SYM_CNT_W=2
# package-text: 11'd640 : 11'd576 => 11'd20 : 11'd18

[tasks]
discarded_slip_ignored

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-assertions ck_pkg_formal.sv ck_framer.sv --top ck_framer
read_slang ck_pkg_formal.sv ck_framer_formal.sv --top ck_framer_formal -G MITER=1
prep -top ck_framer_formal
discarded_slip_ignored: chformal -assert -remove c:* c:g_miter.discarded_slip_ignored %d

[files]
rtl/ck_framer.sv
dv/formal/framer/ck_framer_formal.sv
