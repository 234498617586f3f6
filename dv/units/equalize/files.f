rtl/ck_pkg.sv
rtl/ck_arith_pkg.sv
rtl/ck_mul.sv
rtl/ck_cmul.sv
rtl/ck_sine_rom.sv
rtl/ck_sincos.sv
rtl/ck_equalize_lane.sv
rtl/ck_equalize.sv
dv/units/equalize/ck_equalize_tb.sv
dv/units/equalize/ck_equalize_small_tb.sv
