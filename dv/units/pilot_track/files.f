rtl/ck_pkg.sv
rtl/ck_arith_pkg.sv
rtl/ck_mul.sv
rtl/ck_cmul.sv
rtl/ck_cordic_vec.sv
rtl/ck_ram_1r1w.sv
rtl/ck_pilot_track_front.sv
rtl/ck_pilot_track_norm.sv
rtl/ck_pilot_track_hold.sv
rtl/ck_pilot_track_residual.sv
rtl/ck_pilot_track_filter.sv
rtl/ck_pilot_track.sv
dv/units/pilot_track/ck_pilot_track_tb.sv
