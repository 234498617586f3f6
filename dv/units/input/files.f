rtl/ck_pkg.sv
rtl/ck_input.sv
dv/lib/ck_unit_port.sv
dv/units/input/ck_input_tb.sv
