+define+CK_NUM_ANT=4
rtl/ck_pkg.sv
rtl/ck_arith_pkg.sv
rtl/ck_detect_pkg.sv
rtl/ck_mul.sv
rtl/ck_cmul.sv
rtl/ck_cordic_vec.sv
rtl/ck_sine_rom.sv
rtl/ck_sincos.sv
rtl/ck_ram_1r1w.sv
rtl/ck_ram_1p.sv
rtl/ck_regs_pkg.sv
rtl/ck_regs_settings.sv
rtl/ck_regs_tables.sv
rtl/ck_regs_report.sv
rtl/ck_regs.sv
rtl/ck_input.sv
rtl/ck_rx_ctrl.sv
rtl/ck_detect_window_sum.sv
rtl/ck_detect_plateau.sv
rtl/ck_detect_confirm.sv
rtl/ck_detect_ctrl.sv
rtl/ck_detect.sv
rtl/ck_derotate.sv
rtl/ck_timing_tree.sv
rtl/ck_timing_corr.sv
rtl/ck_timing_power.sv
rtl/ck_timing_sum.sv
rtl/ck_timing_argmax.sv
rtl/ck_timing.sv
rtl/ck_align_buffer.sv
rtl/ck_framer.sv
rtl/ck_fft_twiddle_rom.sv
rtl/ck_fft_delay.sv
rtl/ck_fft_window.sv
rtl/ck_fft_stage.sv
rtl/ck_fft_rotate.sv
rtl/ck_fft_final.sv
rtl/ck_fft.sv
rtl/ck_bin_store.sv
rtl/ck_chest_angle.sv
rtl/ck_chest_dot.sv
rtl/ck_chest_fir.sv
rtl/ck_chest_antenna.sv
rtl/ck_chest_spread.sv
rtl/ck_chest_taps.sv
rtl/ck_chest_pilot_queue.sv
rtl/ck_chest.sv
rtl/ck_pilot_track_front.sv
rtl/ck_pilot_track_norm.sv
rtl/ck_pilot_track_hold.sv
rtl/ck_pilot_track_residual.sv
rtl/ck_pilot_track_filter.sv
rtl/ck_pilot_track.sv
rtl/ck_equalize_lane.sv
rtl/ck_equalize.sv
rtl/ck_out_buffer.sv
rtl/ck_ofdm_rx.sv
