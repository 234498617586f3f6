rtl/ck_pkg.sv
rtl/ck_ram_1r1w.sv
-f dv/lib/macros.f
rtl/ck_align_buffer.sv
rtl/ck_framer.sv
rtl/ck_rx_ctrl.sv
dv/units/framer/ck_framer_tb.sv
