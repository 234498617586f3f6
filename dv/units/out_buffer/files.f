rtl/ck_pkg.sv
rtl/ck_ram_1r1w.sv
rtl/ck_out_buffer.sv
-f dv/lib/macros.f
dv/lib/ck_unit_port.sv
dv/units/out_buffer/ck_out_buffer_tb.sv
