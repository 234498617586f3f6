rtl/ck_pkg.sv
rtl/ck_arith_pkg.sv
rtl/ck_mul.sv
rtl/ck_cmul.sv
rtl/ck_cordic_vec.sv
rtl/ck_sine_rom.sv
rtl/ck_sincos.sv
rtl/ck_ram_1r1w.sv
rtl/ck_ram_1p.sv
-f dv/lib/macros.f
dv/lib/ck_unit_port.sv
dv/units/common/ck_common_tb.sv
