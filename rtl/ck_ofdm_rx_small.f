+define+CK_NUM_ANT=1
rtl/ck_pkg.sv
rtl/ck_regs.sv
rtl/ck_ofdm_rx.sv
