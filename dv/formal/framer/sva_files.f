rtl/ck_pkg.sv
rtl/ck_framer.sv
dv/formal/framer/ck_framer_sva.sv
dv/formal/framer/ck_framer_sva_tb.sv
