# package: FFT_N=16 SIDX_W=6 SYM_CNT_W=3
# package-text: 11'd640 : 11'd576 => 11'd20 : 11'd18

[tasks]
accepted_slip_acknowledged
slip_ack_window
slip_moves_window
discarded_slip_ignored

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions ck_pkg_formal.sv ck_framer.sv --top ck_framer
~discarded_slip_ignored: read_slang ck_pkg_formal.sv ck_framer_formal.sv --top ck_framer_formal
discarded_slip_ignored: read_slang ck_pkg_formal.sv ck_framer_formal.sv --top ck_framer_formal -G MITER=1
hierarchy -top ck_framer_formal
proc
flatten
# Drive the helper ports from the framers, then turn them into internal wires
# Merge the front end's alias wires first, or the connection cuts them off the ports
opt_clean
script framer_state.ys
discarded_slip_ignored: script framer_reference_state.ys
delete -input w:state_*
discarded_slip_ignored: delete -input w:reference_*
prep -top ck_framer_formal
check -assert
accepted_slip_acknowledged: chformal -assert -remove c:* c:accepted_slip_acknowledged c:*helper_* %u %d
slip_ack_window: chformal -assert -remove c:* c:slip_ack_window c:*helper_* %u %d
slip_moves_window: chformal -assert -remove c:* c:slip_moves_window c:*helper_* %u %d
discarded_slip_ignored: chformal -assert -remove c:* c:g_miter.discarded_slip_ignored c:*helper_* %u %d

[files]
rtl/ck_framer.sv
dv/formal/framer/ck_framer_formal.sv
dv/formal/framer/ck_framer_expect.svh
dv/formal/framer/framer_state.ys
dv/formal/framer/framer_reference_state.ys
