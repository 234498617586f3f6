-f dv/lib/macros.f
rtl/ck_pkg.sv
rtl/ck_arith_pkg.sv
rtl/ck_mul.sv
rtl/ck_cmul.sv
rtl/ck_cordic_vec.sv
rtl/ck_sine_rom.sv
rtl/ck_sincos.sv
rtl/ck_ram_1r1w.sv
rtl/ck_ram_1p.sv
rtl/ck_chest_pilot_queue.sv
rtl/ck_bin_store.sv
rtl/ck_chest_dot.sv
rtl/ck_chest_fir.sv
rtl/ck_chest_angle.sv
rtl/ck_chest_antenna.sv
rtl/ck_chest_spread.sv
rtl/ck_chest_taps.sv
rtl/ck_chest.sv
dv/units/chest/ck_chest_tb.sv
