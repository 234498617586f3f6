rtl/ck_pkg.sv
rtl/ck_arith_pkg.sv
rtl/ck_detect_pkg.sv
rtl/ck_mul.sv
rtl/ck_cmul.sv
rtl/ck_cordic_vec.sv
rtl/ck_detect_window_sum.sv
rtl/ck_detect_plateau.sv
rtl/ck_detect_confirm.sv
rtl/ck_detect_ctrl.sv
rtl/ck_detect.sv
dv/lib/ck_unit_port.sv
dv/units/detect/ck_detect_tb.sv
