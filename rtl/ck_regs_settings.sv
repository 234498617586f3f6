// Register settings and commit check

module ck_regs_settings
  import ck_pkg::*;
  import ck_regs_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_BUILD
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic          [APB_ADDR_W-1:0] address,
    input  ck_reg_write_t                  register_write,
    input  logic                           pilots_ok,
    output logic                           mapped,
    output logic          [APB_DATA_W-1:0] read_data,
    output logic                           enable,
    output logic                           cfg_error,
    output ck_ctx_t                        ctx_next,
    output ck_det_par_t                    det_par
);

  localparam logic [MAX_ANT-1:0] BUILT_ANTENNAS = MAX_ANT'((1 << CFG.num_ant) - 1);

  // Reset values, the settings that met the timing target in the model
  localparam logic [SYM_CNT_W-1:0] RESET_NUM_DATA = 10'd8;
  localparam logic [FFT_LOG2-1:0] RESET_FFT_SHIFT = 9'h155;
  localparam logic [6:0] RESET_NC = 7'd56;
  localparam logic [7:0] RESET_BACKOFF = 8'd8;
  localparam logic [6:0] RESET_TOL = 7'd16;
  localparam logic [7:0] RESET_LS2_PEAK_FRAC = 8'd64;
  localparam logic signed [11:0] RESET_SEARCH_OFFSET = -12'sd32;
  localparam logic [9:0] RESET_SEARCH_LEN = 10'd480;
  localparam logic [7:0] RESET_OUT_SCALE = 8'd45;
  localparam logic [7:0] RESET_WEIGHT_SCALE = 8'd16;
  localparam logic [SMOOTH_NUM_THR-1:0][SMOOTH_THR_W-1:0] RESET_SMOOTH_THR = '{
      16'd64555,
      16'd64946
  };

  // Low-pass smoothing windows, one per half-width in each set, each summing to 1024
  localparam ck_smooth_set_t [SMOOTH_SETS-1:0] RESET_SMOOTH_TAPS = '{
      '{
          '{12'sd48, -12'sd35, -12'sd63, -12'sd41, 12'sd17, 12'sd92, 12'sd163, 12'sd214, 12'sd234},
          '{12'sd0, 12'sd43, -12'sd54, -12'sd65, -12'sd12, 12'sd75, 12'sd165, 12'sd231, 12'sd258},
          '{12'sd8, -12'sd8, 12'sd16, -12'sd63, -12'sd36, 12'sd54, 12'sd161, 12'sd243, 12'sd274},
          '{12'sd25, -12'sd42, 12'sd19, -12'sd41, -12'sd34, 12'sd49, 12'sd157, 12'sd243, 12'sd274},
          '{12'sd33, -12'sd39, -12'sd30, 12'sd40, -12'sd86, 12'sd40, 12'sd163, 12'sd251, 12'sd284},
          '{12'sd35, -12'sd26, -12'sd46, -12'sd15, 12'sd62, -12'sd85, 12'sd139, 12'sd285, 12'sd336},
          '{12'sd51, -12'sd14, -12'sd68, -12'sd68, 12'sd4, 12'sd135, 12'sd9, 12'sd290, 12'sd386},
          '{12'sd26, 12'sd11, -12'sd32, -12'sd60, -12'sd43, 12'sd28, 12'sd142, 12'sd301, 12'sd350},
          '{-12'sd41, 12'sd56, 12'sd58, -12'sd6, -12'sd83, -12'sd104, 12'sd2, 12'sd302, 12'sd840}
      },
      '{
          '{12'sd38, -12'sd43, -12'sd57, -12'sd25, 12'sd34, 12'sd100, 12'sd159, 12'sd199, 12'sd214},
          '{12'sd0, 12'sd20, -12'sd51, -12'sd43, 12'sd13, 12'sd88, 12'sd160, 12'sd210, 12'sd230},
          '{12'sd4, -12'sd5, -12'sd24, -12'sd39, 12'sd8, 12'sd83, 12'sd158, 12'sd211, 12'sd231},
          '{12'sd11, -12'sd22, 12'sd12, -12'sd69, 12'sd0, 12'sd85, 12'sd162, 12'sd216, 12'sd235},
          '{12'sd20, -12'sd30, -12'sd19, 12'sd33, -12'sd89, 12'sd56, 12'sd169, 12'sd241, 12'sd266},
          '{12'sd43, -12'sd43, -12'sd55, -12'sd7, 12'sd80, -12'sd80, 12'sd143, 12'sd278, 12'sd324},
          '{12'sd86, -12'sd60, -12'sd107, -12'sd65, 12'sd40, 12'sd178, 12'sd32, 12'sd270, 12'sd348},
          '{12'sd46, -12'sd18, -12'sd54, -12'sd55, -12'sd19, 12'sd49, 12'sd139, 12'sd306, 12'sd324},
          '{-12'sd43, 12'sd65, 12'sd56, -12'sd16, -12'sd91, -12'sd105, 12'sd6, 12'sd304, 12'sd848}
      },
      '{
          '{-12'sd64, -12'sd21, 12'sd19, 12'sd54, 12'sd84, 12'sd108, 12'sd126, 12'sd136, 12'sd140},
          '{12'sd0, -12'sd71, -12'sd14, 12'sd37, 12'sd79, 12'sd113, 12'sd137, 12'sd152, 12'sd158},
          '{-12'sd28, 12'sd31, -12'sd76, 12'sd0, 12'sd63, 12'sd113, 12'sd149, 12'sd171, 12'sd181},
          '{-12'sd53, 12'sd5, 12'sd62, -12'sd70, 12'sd26, 12'sd102, 12'sd157, 12'sd190, 12'sd200},
          '{-12'sd69, -12'sd21, 12'sd35, 12'sd93, -12'sd35, 12'sd73, 12'sd151, 12'sd198, 12'sd212},
          '{-12'sd62, -12'sd37, 12'sd4, 12'sd54, 12'sd108, 12'sd55, 12'sd137, 12'sd186, 12'sd201},
          '{-12'sd22, -12'sd30, -12'sd19, 12'sd8, 12'sd45, 12'sd88, 12'sd177, 12'sd198, 12'sd204},
          '{12'sd28, -12'sd17, -12'sd38, -12'sd35, -12'sd9, 12'sd39, 12'sd109, 12'sd319, 12'sd309},
          '{12'sd118, -12'sd13, -12'sd94, -12'sd122, -12'sd91, 12'sd2, 12'sd159, 12'sd385, 12'sd680}
      }
  };

  localparam ck_ctx_t RESET_CTX = '{
      cp_long: 1'b0,
      num_data: RESET_NUM_DATA,
      fft_shift: RESET_FFT_SHIFT,
      ant_mask: BUILT_ANTENNAS,
      timing: '{
          nc: RESET_NC,
          backoff: RESET_BACKOFF,
          search_offset: RESET_SEARCH_OFFSET,
          search_len: RESET_SEARCH_LEN,
          tol: RESET_TOL,
          ls2_peak_frac: RESET_LS2_PEAK_FRAC
      },
      chest: '{smooth_en: 1'b1, smooth_thr: RESET_SMOOTH_THR, smooth_taps: RESET_SMOOTH_TAPS},
      track: '{
          phase_gain: 4'd1,
          freq_gain: 4'd3,
          slope_gain: 4'd1,
          rate_gain: 4'd4,
          nco_en: 1'b1,
          slip_en: 1'b1
      },
      eq: '{out_scale: RESET_OUT_SCALE, weight_scale: RESET_WEIGHT_SCALE}
  };

  // Staged and committed sets
  ck_ctx_t staged_q;
  ck_ctx_t committed_q;
  ck_det_par_t det_q;
  logic enable_q;

  // Write decode
  logic [APB_DATA_W-1:0] write_data;
  logic [APB_DATA_W/8-1:0] write_strobe;
  logic [TAP_INDEX_W-1:0] tap_offset;
  logic [TAP_WINDOW_W-1:0] tap_window;
  logic [TAP_NUMBER_W-1:0] tap_number;
  logic is_smooth_tap;
  logic [SMOOTH_TAP_W-1:0] tap_read;
  logic [SET_TAP_INDEX_W-1:0] set_tap_index;
  logic is_set_tap;
  logic [SMOOTH_TAP_W-1:0] set_tap_read;
  logic staged_ok;
  logic commit_request;
  logic enable_request;
  logic disable_request;

  // Pack the registers for read back
  function automatic logic [APB_DATA_W-1:0] pkt_word(input ck_ctx_t ctx);
    logic [APB_DATA_W-1:0] value;
    value = '0;
    value[0] = ctx.cp_long;
    value[7:4] = ctx.ant_mask;
    value[16+:SYM_CNT_W] = ctx.num_data;
    return value;
  endfunction

  function automatic logic [APB_DATA_W-1:0] timing0_word(input ck_timing_par_t timing);
    logic [APB_DATA_W-1:0] value;
    value = '0;
    value[6:0] = timing.nc;
    value[15:8] = timing.backoff;
    value[22:16] = timing.tol;
    value[31:24] = timing.ls2_peak_frac;
    return value;
  endfunction

  function automatic logic [APB_DATA_W-1:0] timing1_word(input ck_timing_par_t timing);
    logic [APB_DATA_W-1:0] value;
    value = '0;
    value[11:0] = timing.search_offset;
    value[25:16] = timing.search_len;
    return value;
  endfunction

  function automatic logic [APB_DATA_W-1:0] track_word(input ck_track_par_t track);
    logic [APB_DATA_W-1:0] value;
    value = '0;
    value[3:0] = track.phase_gain;
    value[7:4] = track.freq_gain;
    value[11:8] = track.slope_gain;
    value[15:12] = track.rate_gain;
    value[16] = track.nco_en;
    value[17] = track.slip_en;
    return value;
  endfunction

  function automatic logic [APB_DATA_W-1:0] eq_word(input ck_eq_par_t eq);
    logic [APB_DATA_W-1:0] value;
    value = '0;
    value[7:0] = eq.out_scale;
    value[15:8] = eq.weight_scale;
    return value;
  endfunction

  function automatic logic [APB_DATA_W-1:0] det0_word(input ck_det_par_t det);
    logic [APB_DATA_W-1:0] value;
    value = '0;
    value[7:0] = det.plateau_frac;
    value[15:8] = det.plateau_hold;
    value[23:16] = det.confirm_frac;
    return value;
  endfunction

  function automatic logic [APB_DATA_W-1:0] det1_word(input ck_det_par_t det);
    logic [APB_DATA_W-1:0] value;
    value = '0;
    value[10:0] = det.acc_len;
    value[27:16] = det.fall_timeout;
    return value;
  endfunction

  assign write_data = register_write.data;
  assign write_strobe = register_write.strobe;

  // Locate a smoothing tap of set 0
  assign tap_offset = TAP_INDEX_W'(address[APB_ADDR_W-1:2] - ADDR_SMOOTH_TAP[APB_ADDR_W-1:2]);
  assign tap_window = tap_offset[TAP_INDEX_W-1:TAP_NUMBER_W];
  assign tap_number = tap_offset[TAP_NUMBER_W-1:0];
  assign is_smooth_tap = address >= ADDR_SMOOTH_TAP && address < ADDR_SMOOTH_TAP_END &&
      tap_number <= TAP_NUMBER_W'(SMOOTH_HALF);

  // Locate a smoothing tap of the later sets, which follow each other without gaps
  assign set_tap_index = SET_TAP_INDEX_W'(
      address[APB_ADDR_W-1:2] - ADDR_SMOOTH_SET_TAP[APB_ADDR_W-1:2]);
  assign is_set_tap = address >= ADDR_SMOOTH_SET_TAP && address < ADDR_SMOOTH_SET_TAP_END;

  // Decode the address
  always_comb begin
    unique case (address)
      ADDR_CTRL, ADDR_COMMIT, ADDR_PKT, ADDR_FFT, ADDR_TIMING0, ADDR_TIMING1, ADDR_TRACK, ADDR_EQ,
      ADDR_SMOOTH, ADDR_SMOOTH_THR, ADDR_DET0, ADDR_DET1: begin
        mapped = 1'b1;
      end
      default: begin
        mapped = is_smooth_tap || is_set_tap;
      end
    endcase
  end

  // Check the staged set as one
  always_comb begin
    logic [11:0] period;
    logic [11:0] cyclic_prefix;
    logic [11:0] search_limit;
    logic [11:0] align_span;
    period = staged_q.cp_long ? 12'd640 : 12'd576;
    cyclic_prefix = staged_q.cp_long ? 12'd128 : 12'd64;
    search_limit = period - 12'(staged_q.timing.nc) - 12'(2 * staged_q.timing.tol);
    align_span = 12'(staged_q.timing.search_len) + 12'(staged_q.timing.backoff) +
        12'(staged_q.timing.tol);
    staged_ok = staged_q.num_data != '0 && staged_q.ant_mask != '0 &&
        (staged_q.ant_mask & ~BUILT_ANTENNAS) == '0 && staged_q.timing.nc >= 7'd1 &&
        staged_q.timing.nc <= 7'd64 && staged_q.timing.tol <= 7'd64 &&
        12'(staged_q.timing.nc) + 12'(staged_q.timing.backoff) <= cyclic_prefix + 12'd1 &&
        staged_q.timing.search_len != '0 && 12'(staged_q.timing.search_len) <= search_limit &&
        align_span <= period &&
        staged_q.timing.search_offset >= -12'sd256 && staged_q.timing.search_offset <= 12'sd255;
  end

  // Decode the control writes
  assign commit_request = register_write.valid && address == ADDR_COMMIT && write_strobe[0] &&
      write_data[0];
  assign enable_request = register_write.valid && address == ADDR_CTRL && write_strobe[0] &&
      write_data[0] && !enable_q;
  assign disable_request = register_write.valid && address == ADDR_CTRL && write_strobe[0] &&
      !write_data[0];
  assign cfg_error = (commit_request && !staged_ok) || (enable_request && !pilots_ok);

  // Hold control and packet settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      staged_q <= RESET_CTX;
      committed_q <= RESET_CTX;
      det_q <= '0;
      det_q.plateau_frac <= 8'd128;
      det_q.plateau_hold <= 8'd32;
      det_q.confirm_frac <= 8'd20;
      det_q.acc_len <= 11'd512;
      det_q.fall_timeout <= 12'd1152;
    end else begin
      if (enable_request && pilots_ok) begin
        enable_q <= 1'b1;
      end else if (disable_request) begin
        enable_q <= 1'b0;
      end

      if (commit_request && staged_ok) begin
        committed_q <= staged_q;
      end

      if (register_write.valid) begin
        unique case (address)
          ADDR_PKT: begin
            logic [APB_DATA_W-1:0] value;
            value = merge(pkt_word(staged_q), write_data, write_strobe);
            staged_q.cp_long  <= value[0];
            staged_q.ant_mask <= value[7:4];
            staged_q.num_data <= value[16+:SYM_CNT_W];
          end
          ADDR_FFT: begin
            logic [APB_DATA_W-1:0] value;
            value = merge(APB_DATA_W'(staged_q.fft_shift), write_data, write_strobe);
            staged_q.fft_shift <= value[FFT_LOG2-1:0];
          end
          ADDR_TIMING0: begin
            logic [APB_DATA_W-1:0] value;
            value = merge(timing0_word(staged_q.timing), write_data, write_strobe);
            staged_q.timing.nc <= value[6:0];
            staged_q.timing.backoff <= value[15:8];
            staged_q.timing.tol <= value[22:16];
            staged_q.timing.ls2_peak_frac <= value[31:24];
          end
          ADDR_TIMING1: begin
            logic [APB_DATA_W-1:0] value;
            value = merge(timing1_word(staged_q.timing), write_data, write_strobe);
            staged_q.timing.search_offset <= value[11:0];
            staged_q.timing.search_len <= value[25:16];
          end
          ADDR_TRACK: begin
            logic [APB_DATA_W-1:0] value;
            value = merge(track_word(staged_q.track), write_data, write_strobe);
            staged_q.track.phase_gain <= value[3:0];
            staged_q.track.freq_gain <= value[7:4];
            staged_q.track.slope_gain <= value[11:8];
            staged_q.track.rate_gain <= value[15:12];
            staged_q.track.nco_en <= value[16];
            staged_q.track.slip_en <= value[17];
          end
          ADDR_EQ: begin
            logic [APB_DATA_W-1:0] value;
            value = merge(eq_word(staged_q.eq), write_data, write_strobe);
            staged_q.eq.out_scale <= value[7:0];
            staged_q.eq.weight_scale <= value[15:8];
          end
          ADDR_SMOOTH: begin
            logic [APB_DATA_W-1:0] value;
            value = merge(APB_DATA_W'(staged_q.chest.smooth_en), write_data, write_strobe);
            staged_q.chest.smooth_en <= value[0];
          end
          ADDR_SMOOTH_THR: begin
            logic [APB_DATA_W-1:0] value;
            value = merge(APB_DATA_W'(staged_q.chest.smooth_thr), write_data, write_strobe);
            staged_q.chest.smooth_thr <= value[SMOOTH_NUM_THR*SMOOTH_THR_W-1:0];
          end
          ADDR_DET0: begin
            logic [APB_DATA_W-1:0] value;
            value = merge(det0_word(det_q), write_data, write_strobe);
            det_q.plateau_frac <= value[7:0];
            det_q.plateau_hold <= value[15:8];
            det_q.confirm_frac <= value[23:16];
          end
          ADDR_DET1: begin
            logic [APB_DATA_W-1:0] value;
            value = merge(det1_word(det_q), write_data, write_strobe);
            det_q.acc_len <= value[10:0];
            det_q.fall_timeout <= value[27:16];
          end
          default: begin
            logic [APB_DATA_W-1:0] value;
            if (is_smooth_tap) begin
              value = merge(APB_DATA_W'(tap_read), write_data, write_strobe);
              for (int window = 0; window < SMOOTH_WINDOWS; window++) begin
                for (int tap = 0; tap < SMOOTH_WINDOWS; tap++) begin
                  if (tap_window == TAP_WINDOW_W'(window) && tap_number == TAP_NUMBER_W'(tap)) begin
                    staged_q.chest.smooth_taps[0][window][tap] <= value[SMOOTH_TAP_W-1:0];
                  end
                end
              end
            end
            if (is_set_tap) begin
              value = merge(APB_DATA_W'(set_tap_read), write_data, write_strobe);
              for (int set = 1; set < SMOOTH_SETS; set++) begin
                for (int window = 0; window < SMOOTH_WINDOWS; window++) begin
                  for (int tap = 0; tap < SMOOTH_WINDOWS; tap++) begin
                    if (set_tap_index == set_tap_word(set, window, tap)) begin
                      staged_q.chest.smooth_taps[set][window][tap] <= value[SMOOTH_TAP_W-1:0];
                    end
                  end
                end
              end
            end
          end
        endcase
      end
    end
  end

  // Pick the addressed smoothing tap
  always_comb begin
    tap_read = '0;
    for (int window = 0; window < SMOOTH_WINDOWS; window++) begin
      for (int tap = 0; tap < SMOOTH_WINDOWS; tap++) begin
        if (tap_window == TAP_WINDOW_W'(window) && tap_number == TAP_NUMBER_W'(tap)) begin
          tap_read = staged_q.chest.smooth_taps[0][window][tap];
        end
      end
    end
  end

  always_comb begin
    set_tap_read = '0;
    for (int set = 1; set < SMOOTH_SETS; set++) begin
      for (int window = 0; window < SMOOTH_WINDOWS; window++) begin
        for (int tap = 0; tap < SMOOTH_WINDOWS; tap++) begin
          if (set_tap_index == set_tap_word(set, window, tap)) begin
            set_tap_read = staged_q.chest.smooth_taps[set][window][tap];
          end
        end
      end
    end
  end

  // Word of a later set's tap, counted from the first word of set 1
  function automatic logic [SET_TAP_INDEX_W-1:0] set_tap_word(input int set, input int window,
                                                              input int tap);
    return SET_TAP_INDEX_W'(((set - 1) * SMOOTH_WINDOWS + window) * SMOOTH_WINDOWS + tap);
  endfunction

  // Select read data
  always_comb begin
    read_data = '0;
    unique case (address)
      ADDR_CTRL: read_data = APB_DATA_W'(enable_q);
      ADDR_PKT: read_data = pkt_word(staged_q);
      ADDR_FFT: read_data = APB_DATA_W'(staged_q.fft_shift);
      ADDR_TIMING0: read_data = timing0_word(staged_q.timing);
      ADDR_TIMING1: read_data = timing1_word(staged_q.timing);
      ADDR_TRACK: read_data = track_word(staged_q.track);
      ADDR_EQ: read_data = eq_word(staged_q.eq);
      ADDR_SMOOTH: read_data = APB_DATA_W'(staged_q.chest.smooth_en);
      ADDR_SMOOTH_THR: read_data = APB_DATA_W'(staged_q.chest.smooth_thr);
      ADDR_DET0: read_data = det0_word(det_q);
      ADDR_DET1: read_data = det1_word(det_q);
      default: begin
        if (is_smooth_tap) begin
          read_data = APB_DATA_W'(tap_read);
        end else if (is_set_tap) begin
          read_data = APB_DATA_W'(set_tap_read);
        end
      end
    endcase
  end

  assign enable   = enable_q;
  assign ctx_next = committed_q;
  assign det_par  = det_q;

  // Assertions
  committed_set_checked :
  assert property (@(posedge clk) disable iff (!rst_n) commit_request && !staged_ok |=> $stable(
      committed_q
  ));
  enabled_only_with_pilots :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      enable_q
  ) && enable_q |-> $past(
      pilots_ok
  ));

endmodule
