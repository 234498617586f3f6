rtl/ck_pkg.sv
rtl/ck_arith_pkg.sv
rtl/ck_mul.sv
rtl/ck_cmul.sv
rtl/ck_ram_1r1w.sv
dv/lib/fakeregfile_128x64.sv
rtl/ck_fft_twiddle_rom.sv
rtl/ck_fft_delay.sv
rtl/ck_fft_window.sv
rtl/ck_fft_stage.sv
rtl/ck_fft_rotate.sv
rtl/ck_fft_final.sv
rtl/ck_fft.sv
dv/units/fft/ck_fft_tb.sv
