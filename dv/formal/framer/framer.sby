# package: FFT_N=16
# package-text: 11'd640 : 11'd576 => 11'd20 : 11'd18

[tasks]
first_in_window
window_continues
window_full_length
window_spacing
tag_stable
discarded_slip_unacknowledged
slip_ack_window

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-assertions ck_pkg_formal.sv ck_framer.sv --top ck_framer
read_slang ck_pkg_formal.sv ck_framer_formal.sv --top ck_framer_formal
# Drop the slip proofs' helper ports, which these properties leave unused
delete -input w:state_* w:reference_*
prep -top ck_framer_formal
first_in_window: chformal -assert -remove c:* c:first_in_window %d
window_continues: chformal -assert -remove c:* c:window_continues %d
window_full_length: chformal -assert -remove c:* c:window_full_length %d
window_spacing: chformal -assert -remove c:* c:window_spacing %d
tag_stable: chformal -assert -remove c:* c:tag_stable %d
discarded_slip_unacknowledged: chformal -assert -remove c:* c:discarded_slip_unacknowledged %d
slip_ack_window: chformal -assert -remove c:* c:slip_ack_window %d

[files]
rtl/ck_framer.sv
dv/formal/framer/ck_framer_formal.sv
dv/formal/framer/ck_framer_expect.svh
