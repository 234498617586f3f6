rtl/ck_pkg.sv
rtl/ck_ram_1r1w.sv
-f dv/lib/macros.f
rtl/ck_out_buffer.sv
rtl/ck_cut_end.sv
dv/units/cut_end/ck_cut_end_tb.sv
