rtl/ck_pkg.sv
rtl/ck_ram_1r1w.sv
rtl/ck_out_buffer.sv
-f dv/lib/macros.f
dv/formal/out_buffer/ck_out_buffer_sva.sv
dv/formal/out_buffer/ck_out_buffer_sva_tb.sv
