// Register file

module ck_regs
  import ck_pkg::*;
#(
  parameter ck_cfg_t CFG = CK_CFG_BUILD,
  parameter type apb_req_t = ck_apb_req_t,
  parameter type apb_rsp_t = ck_apb_rsp_t
) (
  input  logic            clk,
  input  logic            rst_n,
  input  apb_req_t        apb_req,
  output apb_rsp_t        apb_rsp,
  input  ck_status_t      status,
  output logic            enable,
  output ck_ctx_t         ctx_next,
  output ck_det_par_t     det_par,
  output ck_short_coef_t  short_coef,
  output ck_long_coef_t   long_coef,
  output ck_long_qpsk_t   long_qpsk,
  output ck_pilot_table_t pilot_table,
  output ck_pilot_mask_t  pilot_mask,
  output logic            irq
);

  // Register addresses
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMMIT = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATE = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_EN = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_PENDING = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_PKT = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_FFT = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_TIMING0 = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_TIMING1 = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRACK = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_EQ = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_SMOOTH = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_SMOOTH_TAP = 12'h180;
  localparam logic [APB_ADDR_W-1:0] ADDR_DET0 = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] ADDR_DET1 = 12'h0C4;
  localparam logic [APB_ADDR_W-1:0] ADDR_RES_COARSE = 12'h100;
  localparam logic [APB_ADDR_W-1:0] ADDR_RES_RESIDUAL = 12'h104;
  localparam logic [APB_ADDR_W-1:0] ADDR_RES_THETA1 = 12'h108;
  localparam logic [APB_ADDR_W-1:0] ADDR_RES_THETA2 = 12'h10C;
  localparam logic [APB_ADDR_W-1:0] ADDR_RES_ESTIMATE = 12'h110;
  localparam logic [APB_ADDR_W-1:0] ADDR_RES_EXP = 12'h114;
  localparam logic [APB_ADDR_W-1:0] ADDR_RES_SLIPS = 12'h118;
  localparam logic [APB_ADDR_W-1:0] ADDR_RES_FAIL = 12'h11C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_CLEAR = 12'h13C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_BASE = 12'h140;
  localparam logic [APB_ADDR_W-1:0] ADDR_SHORT_BASE = 12'h400;
  localparam logic [APB_ADDR_W-1:0] ADDR_LONG_BASE = 12'h500;
  localparam logic [APB_ADDR_W-1:0] ADDR_QPSK_BASE = 12'h600;
  localparam logic [APB_ADDR_W-1:0] ADDR_PILOT_BASE = 12'h700;

  // Table geometry
  localparam int unsigned CODES_PER_WORD = 8;
  localparam int unsigned SHORT_WORDS = SHORT_LEN / CODES_PER_WORD;
  localparam int unsigned LONG_WORDS = FFT_N / CODES_PER_WORD;
  localparam int unsigned QPSK_PER_WORD = 16;
  localparam int unsigned QPSK_WORDS = FFT_N / QPSK_PER_WORD;
  localparam int unsigned SMOOTH_SETS = SMOOTH_HALF + 1;
  localparam int unsigned TAP_NUMBER_W = 4;
  localparam int unsigned TAP_SET_W = 4;
  localparam int unsigned TAP_INDEX_W = TAP_SET_W + TAP_NUMBER_W;

  // Counters
  localparam int unsigned CNT_W = 32;
  localparam int unsigned CNT_DETECT = 0;
  localparam int unsigned CNT_FALSE_TRIG = 1;
  localparam int unsigned CNT_SYNC_FAIL = 2;
  localparam int unsigned CNT_PACKET = 3;
  localparam int unsigned CNT_DROP = 4;
  localparam int unsigned CNT_MISMATCH = 5;
  localparam int unsigned CNT_SAT_BASE = 8;
  localparam int unsigned NUM_COUNTERS = CNT_SAT_BASE + MAX_ANT;
  localparam int unsigned COUNTER_SLOTS = 16;

  // Status bits
  localparam int unsigned STATUS_W = 9;
  localparam int unsigned ST_CFG_ERR = 0;
  localparam int unsigned ST_SYNC_FAIL = 1;
  localparam int unsigned ST_DROP = 2;
  localparam int unsigned ST_FFT_OVF = 3;
  localparam int unsigned ST_VALID_MISMATCH = 4;
  localparam int unsigned ST_EARLY_END_LOST = 5;
  localparam int unsigned ST_PKT_DONE = 6;
  localparam int unsigned ST_FALSE_TRIG = 7;
  localparam int unsigned ST_DETECT = 8;

  localparam logic [MAX_ANT-1:0] BUILT_ANTENNAS = MAX_ANT'((1 << CFG.num_ant) - 1);
  localparam logic [31:0] ID_VALUE = {16'h434B, 8'h01, 8'(CFG.num_ant)};

  // Reset values, the settings that met the timing target in the model
  localparam logic [SYM_CNT_W-1:0] RESET_NUM_DATA = 10'd8;
  localparam logic [FFT_LOG2-1:0] RESET_FFT_SHIFT = 9'h155;
  localparam logic [6:0] RESET_NC = 7'd60;
  localparam logic [7:0] RESET_BACKOFF = 8'd1;
  localparam logic [6:0] RESET_TOL = 7'd16;
  localparam logic [7:0] RESET_LS2_PEAK_FRAC = 8'd64;
  localparam logic signed [11:0] RESET_SEARCH_OFFSET = -12'sd32;
  localparam logic [9:0] RESET_SEARCH_LEN = 10'd480;
  localparam logic [7:0] RESET_OUT_SCALE = 8'd45;
  localparam logic [7:0] RESET_WEIGHT_SCALE = 8'd16;

  // Low-pass smoothing windows, one set per half-width, each summing to 1024
  localparam ck_smooth_set_t [SMOOTH_HALF:0] RESET_SMOOTH_TAPS = '{
    '{-12'sd64, -12'sd19, 12'sd21, 12'sd56, 12'sd85, 12'sd107, 12'sd124, 12'sd134, 12'sd136},
    '{12'sd0, -12'sd68, -12'sd11, 12'sd38, 12'sd79, 12'sd112, 12'sd135, 12'sd149, 12'sd156},
    '{12'sd0, 12'sd0, -12'sd68, 12'sd4, 12'sd64, 12'sd112, 12'sd146, 12'sd167, 12'sd174},
    '{12'sd0, 12'sd0, 12'sd0, -12'sd60, 12'sd31, 12'sd103, 12'sd155, 12'sd186, 12'sd194},
    '{12'sd0, 12'sd0, 12'sd0, 12'sd0, -12'sd27, 12'sd78, 12'sd154, 12'sd200, 12'sd214},
    '{12'sd0, 12'sd0, 12'sd0, 12'sd0, 12'sd0, 12'sd56, 12'sd146, 12'sd201, 12'sd218},
    '{12'sd0, 12'sd0, 12'sd0, 12'sd0, 12'sd0, 12'sd0, 12'sd178, 12'sd218, 12'sd232},
    '{12'sd0, 12'sd0, 12'sd0, 12'sd0, 12'sd0, 12'sd0, 12'sd0, 12'sd340, 12'sd344},
    '{12'sd0, 12'sd0, 12'sd0, 12'sd0, 12'sd0, 12'sd0, 12'sd0, 12'sd0, 12'sd1024}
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
    chest: '{smooth_en: 1'b1, smooth_taps: RESET_SMOOTH_TAPS},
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

  // APB phases
  logic out_of_reset_q;
  logic access;
  logic write_access;
  logic read_access;
  logic [APB_ADDR_W-1:0] address;
  logic [APB_ADDR_W-1:0] address_q;
  logic [APB_DATA_W-1:0] write_data;
  logic [APB_DATA_W/8-1:0] write_strobe;

  // Staged and committed sets
  ck_ctx_t staged_q;
  ck_ctx_t committed_q;
  ck_det_par_t det_q;
  logic enable_q;
  logic [STATUS_W-1:0] status_q;
  logic [STATUS_W-1:0] irq_enable_q;
  logic [NUM_COUNTERS-1:0][CNT_W-1:0] counter_q;

  // Tables
  ck_short_coef_t short_q;
  ck_long_coef_t long_q;
  ck_long_qpsk_t qpsk_q;
  ck_pilot_table_t pilot_q;
  ck_pilot_mask_t pilot_mask_q;
  logic pilots_ok_q;

  // Results
  logic signed [ANGLE_W-1:0] coarse_q;
  logic signed [NCO_W-1:0] residual_q;
  logic [SIDX_W-1:0] theta1_q;
  logic [SIDX_W-1:0] theta2_q;
  logic [SIDX_W-1:0] estimate_q;
  logic [FAIL_CODE_W-1:0] fail_q;
  logic [EXP_W-1:0] exp_q;
  logic [7:0] slips_early_q;
  logic [7:0] slips_late_q;

  // Decode
  logic is_table;
  logic is_short;
  logic is_long;
  logic is_qpsk;
  logic is_pilot;
  logic is_smooth_tap;
  logic is_counter;
  logic is_read_only;
  logic mapped;
  logic table_refused;
  logic write_error;
  logic [APB_ADDR_W-3:0] word;
  logic [2:0] short_index;
  logic [5:0] long_index;
  logic [4:0] qpsk_index;
  logic [PILOT_IDX_W-1:0] pilot_index;
  logic [TAP_INDEX_W-1:0] tap_offset;
  logic [TAP_SET_W-1:0] tap_set;
  logic [TAP_NUMBER_W-1:0] tap_number;
  logic tap_writable;
  logic [SMOOTH_TAP_W-1:0] tap_read;
  logic [3:0] counter_index;
  logic [APB_DATA_W-1:0] read_data;
  logic staged_ok;
  logic commit_request;
  logic enable_request;
  logic disable_request;
  logic cfg_error;
  logic [STATUS_W-1:0] status_event;
  logic [STATUS_W-1:0] status_clear;
  logic [NUM_COUNTERS-1:0] counter_event;
  logic [NUM_COUNTERS-1:0] counter_clear;
  logic [COUNTER_SLOTS-1:0][CNT_W-1:0] counter_read;

  // Merge write strobes into a register word
  function automatic logic [APB_DATA_W-1:0] merge(input logic [APB_DATA_W-1:0] old_value,
                                                  input logic [APB_DATA_W-1:0] new_value,
                                                  input logic [APB_DATA_W/8-1:0] strobe);
    logic [APB_DATA_W-1:0] merged;
    for (int byte_index = 0; byte_index < APB_DATA_W / 8; byte_index++) begin
      merged[byte_index*8+:8] = strobe[byte_index] ? new_value[byte_index*8+:8] :
          old_value[byte_index*8+:8];
    end
    return merged;
  endfunction

  // Check a used bin index
  function automatic logic used_bin(input logic [BIN_IDX_W-1:0] bin);
    return (bin >= BIN_IDX_W'(1) && bin <= BIN_IDX_W'(USED_HALF)) ||
        (bin >= BIN_IDX_W'(FFT_N - USED_HALF));
  endfunction

  // Pack the registers for read back
  function automatic logic [APB_DATA_W-1:0] pilot_word(input ck_pilot_entry_t entry);
    return {14'd0, entry.qpsk, 7'd0, entry.bin};
  endfunction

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

  // Follow the APB phases
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign access = apb_req.psel && apb_req.penable && out_of_reset_q;
  assign write_access = access && apb_req.pwrite;
  assign read_access = access && !apb_req.pwrite;
  // Decode the address held since the setup phase
  // APB4 keeps paddr stable from the setup phase through the access phase, so
  // the decode starts from a register rather than from the port.
  always_ff @(posedge clk) begin
    address_q <= apb_req.paddr;
  end

  assign address = address_q;
  assign write_data = apb_req.pwdata;
  assign write_strobe = apb_req.pstrb;
  assign word = address[APB_ADDR_W-1:2];
  assign short_index = 3'(word - ADDR_SHORT_BASE[APB_ADDR_W-1:2]);
  assign long_index = 6'(word - ADDR_LONG_BASE[APB_ADDR_W-1:2]);
  assign qpsk_index = 5'(word - ADDR_QPSK_BASE[APB_ADDR_W-1:2]);
  assign pilot_index = PILOT_IDX_W'(word - ADDR_PILOT_BASE[APB_ADDR_W-1:2]);
  assign tap_offset = TAP_INDEX_W'(word - ADDR_SMOOTH_TAP[APB_ADDR_W-1:2]);
  assign tap_set = tap_offset[TAP_INDEX_W-1:TAP_NUMBER_W];
  assign tap_number = tap_offset[TAP_NUMBER_W-1:0];
  assign tap_writable = tap_number <= tap_set;
  assign counter_index = 4'(word - ADDR_CNT_BASE[APB_ADDR_W-1:2]);

  // Decode the address
  assign is_short = address >= ADDR_SHORT_BASE && address < ADDR_SHORT_BASE + APB_ADDR_W'(SHORT_WORDS * 4);
  assign is_long = address >= ADDR_LONG_BASE && address < ADDR_LONG_BASE + APB_ADDR_W'(LONG_WORDS * 4);
  assign is_qpsk = address >= ADDR_QPSK_BASE && address < ADDR_QPSK_BASE + APB_ADDR_W'(QPSK_WORDS * 4);
  assign is_pilot = address >= ADDR_PILOT_BASE && address < ADDR_PILOT_BASE + APB_ADDR_W'(NUM_PILOTS * 4);
  assign is_table = is_short || is_long || is_qpsk || is_pilot;
  assign is_smooth_tap = address >= ADDR_SMOOTH_TAP &&
      address < ADDR_SMOOTH_TAP + APB_ADDR_W'(SMOOTH_SETS << (TAP_NUMBER_W + 2)) &&
      tap_number <= TAP_NUMBER_W'(SMOOTH_HALF);
  assign is_counter = address >= ADDR_CNT_BASE && address < ADDR_CNT_BASE + APB_ADDR_W'(NUM_COUNTERS * 4) &&
      !(address >= ADDR_CNT_BASE + APB_ADDR_W'(CNT_MISMATCH * 4 + 4) &&
        address < ADDR_CNT_BASE + APB_ADDR_W'(CNT_SAT_BASE * 4));

  always_comb begin
    unique case (address)
      ADDR_ID, ADDR_STATE, ADDR_IRQ_PENDING, ADDR_RES_COARSE, ADDR_RES_RESIDUAL, ADDR_RES_THETA1,
      ADDR_RES_THETA2, ADDR_RES_ESTIMATE, ADDR_RES_EXP, ADDR_RES_SLIPS, ADDR_RES_FAIL: begin
        is_read_only = 1'b1;
      end
      default: begin
        is_read_only = is_counter;
      end
    endcase
  end

  always_comb begin
    unique case (address)
      ADDR_ID, ADDR_CTRL, ADDR_COMMIT, ADDR_STATE, ADDR_STATUS, ADDR_IRQ_EN, ADDR_IRQ_PENDING, ADDR_PKT,
      ADDR_FFT, ADDR_TIMING0, ADDR_TIMING1, ADDR_TRACK, ADDR_EQ, ADDR_SMOOTH, ADDR_DET0, ADDR_DET1,
      ADDR_RES_COARSE, ADDR_RES_RESIDUAL, ADDR_RES_THETA1, ADDR_RES_THETA2, ADDR_RES_ESTIMATE,
      ADDR_RES_EXP, ADDR_RES_SLIPS, ADDR_RES_FAIL, ADDR_CNT_CLEAR: begin
        mapped = address[1:0] == 2'b00;
      end
      default: begin
        mapped = (is_table || is_smooth_tap || is_counter) && address[1:0] == 2'b00;
      end
    endcase
  end

  assign table_refused = is_table && enable_q;
  assign write_error = !mapped || is_read_only || table_refused;

  // Check the staged set as one
  always_comb begin
    logic [11:0] period;
    logic [11:0] cyclic_prefix;
    logic [11:0] search_limit;
    period = staged_q.cp_long ? 12'd640 : 12'd576;
    cyclic_prefix = staged_q.cp_long ? 12'd128 : 12'd64;
    search_limit = period - 12'(staged_q.timing.nc) - 12'(2 * staged_q.timing.tol);
    staged_ok = staged_q.num_data != '0 && staged_q.ant_mask != '0 &&
        (staged_q.ant_mask & ~BUILT_ANTENNAS) == '0 && staged_q.timing.nc >= 7'd1 &&
        staged_q.timing.nc <= 7'd64 && staged_q.timing.tol <= 7'd64 &&
        12'(staged_q.timing.nc) + 12'(staged_q.timing.backoff) <= cyclic_prefix + 12'd1 &&
        staged_q.timing.search_len != '0 && 12'(staged_q.timing.search_len) <= search_limit &&
        staged_q.timing.search_offset >= -12'sd256 && staged_q.timing.search_offset <= 12'sd255;
  end

  assign commit_request = write_access && address == ADDR_COMMIT && write_strobe[0] && write_data[0];
  assign enable_request = write_access && address == ADDR_CTRL && write_strobe[0] && write_data[0] &&
      !enable_q;
  assign disable_request = write_access && address == ADDR_CTRL && write_strobe[0] && !write_data[0];
  assign cfg_error = (commit_request && !staged_ok) || (enable_request && !pilots_ok_q);

  // Hold control and packet settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      irq_enable_q <= '0;
      staged_q <= RESET_CTX;
      committed_q <= RESET_CTX;
      det_q <= '0;
      det_q.plateau_frac <= 8'd128;
      det_q.plateau_hold <= 8'd32;
      det_q.confirm_frac <= 8'd20;
      det_q.acc_len <= 11'd512;
      det_q.fall_timeout <= 12'd1152;
    end else begin
      if (enable_request && pilots_ok_q) begin
        enable_q <= 1'b1;
      end else if (disable_request) begin
        enable_q <= 1'b0;
      end

      if (commit_request && staged_ok) begin
        committed_q <= staged_q;
      end

      if (write_access && !write_error) begin
        unique case (address)
          ADDR_IRQ_EN: begin
            irq_enable_q <= STATUS_W'(merge(APB_DATA_W'(irq_enable_q), write_data, write_strobe));
          end
          ADDR_PKT: begin
            logic [APB_DATA_W-1:0] value;
            value = merge(pkt_word(staged_q), write_data, write_strobe);
            staged_q.cp_long <= value[0];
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
            if (is_smooth_tap && tap_writable) begin
              logic [APB_DATA_W-1:0] value;
              value = merge(APB_DATA_W'(tap_read), write_data, write_strobe);
              for (int set = 0; set < SMOOTH_SETS; set++) begin
                for (int tap = 0; tap <= set; tap++) begin
                  if (tap_set == TAP_SET_W'(set) && tap_number == TAP_NUMBER_W'(tap)) begin
                    staged_q.chest.smooth_taps[set][tap] <= value[SMOOTH_TAP_W-1:0];
                  end
                end
              end
            end
          end
        endcase
      end
    end
  end

  // Write the tables while disabled
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      short_q <= '0;
      long_q <= '0;
      qpsk_q <= '0;
      pilot_q <= '0;
    end else if (write_access && !write_error) begin
      if (is_short) begin
        short_q[short_index*CODES_PER_WORD+:CODES_PER_WORD] <=
            merge(short_q[short_index*CODES_PER_WORD+:CODES_PER_WORD], write_data, write_strobe);
      end
      if (is_long) begin
        long_q[long_index*CODES_PER_WORD+:CODES_PER_WORD] <=
            merge(long_q[long_index*CODES_PER_WORD+:CODES_PER_WORD], write_data, write_strobe);
      end
      if (is_qpsk) begin
        qpsk_q[qpsk_index*QPSK_PER_WORD+:QPSK_PER_WORD] <=
            merge(qpsk_q[qpsk_index*QPSK_PER_WORD+:QPSK_PER_WORD], write_data, write_strobe);
      end
      if (is_pilot) begin
        logic [APB_DATA_W-1:0] value;
        value = merge(pilot_word(pilot_q[pilot_index]), write_data, write_strobe);
        pilot_q[pilot_index].bin <= value[BIN_IDX_W-1:0];
        pilot_q[pilot_index].qpsk <= value[17:16];
      end
    end
  end

  // Check the pilot table and build its mask
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilots_ok_q <= 1'b0;
      pilot_mask_q <= '0;
    end else begin
      logic ok;
      ck_pilot_mask_t mask;
      ok = 1'b1;
      mask = '0;
      for (int entry = 0; entry < NUM_PILOTS; entry++) begin
        ok = ok && used_bin(pilot_q[entry].bin);
        for (int other = entry + 1; other < NUM_PILOTS; other++) begin
          ok = ok && pilot_q[entry].bin != pilot_q[other].bin;
        end
        mask[pilot_q[entry].bin] = 1'b1;
      end
      pilots_ok_q <= ok;
      pilot_mask_q <= mask;
    end
  end

  // Collect sticky status
  always_comb begin
    status_event = '0;
    status_event[ST_CFG_ERR] = cfg_error;
    status_event[ST_SYNC_FAIL] = status.sync_fail;
    status_event[ST_DROP] = status.drop;
    status_event[ST_FFT_OVF] = status.fft_ovf;
    status_event[ST_VALID_MISMATCH] = status.valid_mismatch;
    status_event[ST_EARLY_END_LOST] = status.early_end_lost;
    status_event[ST_PKT_DONE] = status.pkt_done;
    status_event[ST_FALSE_TRIG] = status.false_trig;
    status_event[ST_DETECT] = status.detect;
    status_clear = '0;
    if (write_access && address == ADDR_STATUS) begin
      status_clear = STATUS_W'(merge('0, write_data, write_strobe));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else begin
      status_q <= (status_q & ~status_clear) | status_event;
    end
  end

  // Count events, saturating
  always_comb begin
    counter_event = '0;
    counter_event[CNT_DETECT] = status.detect;
    counter_event[CNT_FALSE_TRIG] = status.false_trig;
    counter_event[CNT_SYNC_FAIL] = status.sync_fail;
    counter_event[CNT_PACKET] = status.pkt_done;
    counter_event[CNT_DROP] = status.drop;
    counter_event[CNT_MISMATCH] = status.valid_mismatch;
    for (int antenna = 0; antenna < MAX_ANT; antenna++) begin
      counter_event[CNT_SAT_BASE+antenna] = status.saturated[antenna] && BUILT_ANTENNAS[antenna];
    end
    counter_clear = '0;
    if (write_access && address == ADDR_CNT_CLEAR) begin
      counter_clear = NUM_COUNTERS'(merge('0, write_data, write_strobe));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_q <= '0;
    end else begin
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        if (counter_clear[index]) begin
          counter_q[index] <= CNT_W'(counter_event[index]);
        end else if (counter_event[index] && counter_q[index] != '1) begin
          counter_q[index] <= counter_q[index] + 1'b1;
        end
      end
    end
  end

  // Latch per-packet results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coarse_q <= '0;
      residual_q <= '0;
      theta1_q <= '0;
      theta2_q <= '0;
      estimate_q <= '0;
      fail_q <= '0;
      exp_q <= '0;
      slips_early_q <= '0;
      slips_late_q <= '0;
    end else begin
      if (status.coarse_valid) begin
        coarse_q <= status.coarse_angle;
      end
      if (status.residual_valid) begin
        residual_q <= status.residual_delta;
      end
      if (status.decision_valid) begin
        theta1_q <= status.theta1;
        theta2_q <= status.theta2;
        estimate_q <= status.estimate;
        fail_q <= status.fail_code;
        slips_early_q <= '0;
        slips_late_q <= '0;
      end else begin
        if (status.slip_early && slips_early_q != '1) begin
          slips_early_q <= slips_early_q + 1'b1;
        end
        if (status.slip_late && slips_late_q != '1) begin
          slips_late_q <= slips_late_q + 1'b1;
        end
      end
      if (status.exp_valid) begin
        exp_q <= status.block_exp;
      end
    end
  end

  // Pad the read arrays to a power of two
  always_comb begin
    counter_read = '0;
    counter_read[NUM_COUNTERS-1:0] = counter_q;
    tap_read = '0;
    for (int set = 0; set < SMOOTH_SETS; set++) begin
      for (int tap = 0; tap <= set; tap++) begin
        if (tap_set == TAP_SET_W'(set) && tap_number == TAP_NUMBER_W'(tap)) begin
          tap_read = staged_q.chest.smooth_taps[set][tap];
        end
      end
    end
  end

  // Select read data
  always_comb begin
    read_data = '0;
    unique case (address)
      ADDR_ID: read_data = ID_VALUE;
      ADDR_CTRL: read_data = APB_DATA_W'(enable_q);
      ADDR_STATE: read_data = APB_DATA_W'({status.seq_state, enable_q});
      ADDR_STATUS: read_data = APB_DATA_W'(status_q);
      ADDR_IRQ_EN: read_data = APB_DATA_W'(irq_enable_q);
      ADDR_IRQ_PENDING: read_data = APB_DATA_W'(status_q & irq_enable_q);
      ADDR_PKT: read_data = pkt_word(staged_q);
      ADDR_FFT: read_data = APB_DATA_W'(staged_q.fft_shift);
      ADDR_TIMING0: read_data = timing0_word(staged_q.timing);
      ADDR_TIMING1: read_data = timing1_word(staged_q.timing);
      ADDR_TRACK: read_data = track_word(staged_q.track);
      ADDR_EQ: read_data = eq_word(staged_q.eq);
      ADDR_SMOOTH: read_data = APB_DATA_W'(staged_q.chest.smooth_en);
      ADDR_DET0: read_data = det0_word(det_q);
      ADDR_DET1: read_data = det1_word(det_q);
      ADDR_RES_COARSE: read_data = APB_DATA_W'($unsigned(coarse_q));
      ADDR_RES_RESIDUAL: read_data = residual_q;
      ADDR_RES_THETA1: read_data = APB_DATA_W'(theta1_q);
      ADDR_RES_THETA2: read_data = APB_DATA_W'(theta2_q);
      ADDR_RES_ESTIMATE: read_data = APB_DATA_W'(estimate_q);
      ADDR_RES_EXP: read_data = APB_DATA_W'(exp_q);
      ADDR_RES_SLIPS: read_data = APB_DATA_W'({slips_early_q, slips_late_q});
      ADDR_RES_FAIL: read_data = APB_DATA_W'(fail_q);
      default: begin
        if (is_counter) begin
          read_data = counter_read[counter_index];
        end else if (is_smooth_tap) begin
          read_data = APB_DATA_W'(tap_read);
        end else if (is_short) begin
          read_data = short_q[short_index*CODES_PER_WORD+:CODES_PER_WORD];
        end else if (is_long) begin
          read_data = long_q[long_index*CODES_PER_WORD+:CODES_PER_WORD];
        end else if (is_qpsk) begin
          read_data = qpsk_q[qpsk_index*QPSK_PER_WORD+:QPSK_PER_WORD];
        end else if (is_pilot) begin
          read_data = pilot_word(pilot_q[pilot_index]);
        end
      end
    endcase
  end

  // Drive the response
  always_comb begin
    apb_rsp = '0;
    apb_rsp.pready = access;
    apb_rsp.pslverr = access && (apb_req.pwrite ? write_error : !mapped);
    apb_rsp.prdata = (read_access && mapped) ? read_data : '0;
  end

  assign enable = enable_q;
  assign ctx_next = committed_q;
  assign det_par = det_q;
  assign short_coef = short_q;
  assign long_coef = long_q;
  assign long_qpsk = qpsk_q;
  assign pilot_table = pilot_q;
  assign pilot_mask = pilot_mask_q;
  assign irq = |(status_q & irq_enable_q);

  // Assertions
  apb_response_in_access : assert property (@(posedge clk) disable iff (!rst_n)
    apb_rsp.pready |-> apb_req.psel && apb_req.penable);
  address_held_from_setup : assert property (@(posedge clk) disable iff (!rst_n)
    access |-> apb_req.paddr == address_q);
  table_unchanged_while_enabled : assert property (@(posedge clk) disable iff (!rst_n)
    enable_q && $past(enable_q) |-> $stable(pilot_q) && $stable(long_q) && $stable(short_q) && $stable(qpsk_q));
  committed_set_checked : assert property (@(posedge clk) disable iff (!rst_n)
    commit_request && !staged_ok |=> $stable(committed_q));

endmodule
