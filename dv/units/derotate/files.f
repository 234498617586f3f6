rtl/ck_pkg.sv
rtl/ck_arith_pkg.sv
rtl/ck_mul.sv
rtl/ck_cmul.sv
rtl/ck_sine_rom.sv
rtl/ck_sincos.sv
rtl/ck_derotate_control.sv
rtl/ck_derotate_rotate.sv
rtl/ck_derotate.sv
dv/lib/ck_unit_port.sv
dv/units/derotate/ck_derotate_tb.sv
