rtl/ck_pkg.sv
rtl/ck_arith_pkg.sv
rtl/ck_mul.sv
rtl/ck_timing_tree.sv
rtl/ck_timing_corr.sv
rtl/ck_timing_power.sv
rtl/ck_timing_sum.sv
rtl/ck_timing_argmax.sv
rtl/ck_timing.sv
dv/units/timing/ck_timing_tb.sv
