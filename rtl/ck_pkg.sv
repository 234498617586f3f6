// Receiver shared definitions

`ifndef CK_NUM_ANT
`define CK_NUM_ANT 1
`endif

package ck_pkg;

  // Build configuration
  localparam int unsigned MAX_ANT = 4;

  typedef struct packed {int unsigned num_ant;} ck_cfg_t;

  localparam ck_cfg_t CK_CFG_SMALL = '{num_ant: 1};
  localparam ck_cfg_t CK_CFG_LARGE = '{num_ant: 4};
  localparam ck_cfg_t CK_CFG_BUILD = '{num_ant: `CK_NUM_ANT};

  // Air interface
  localparam int unsigned FFT_N = 512;
  localparam int unsigned FFT_LOG2 = 9;
  localparam int unsigned PAIRS_PER_SYMBOL = FFT_N / 2;
  localparam int unsigned SHORT_LEN = 64;
  localparam int unsigned SHORT_REPEATS = 16;
  localparam int unsigned CP_SHORT = 64;
  localparam int unsigned CP_LONG = 128;
  localparam int unsigned USED_HALF = 200;
  localparam int unsigned NUM_PILOTS = 16;
  localparam int unsigned NUM_DATA_BINS = 384;
  localparam int unsigned BEATS_PER_SYMBOL = NUM_DATA_BINS / 2;

  // Word widths
  localparam int unsigned SAMPLE_W = 12;
  localparam int unsigned DEROT_W = 12;
  localparam int unsigned BIN_W = 16;
  localparam int unsigned CHAN_W = 16;
  localparam int unsigned OUT_W = 16;
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned NCO_W = 32;
  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned SLOPE_W = 16;
  localparam int unsigned SIDX_W = 16;
  localparam int unsigned PIDX_W = SIDX_W - 1;
  localparam int unsigned VER_W = 4;
  localparam int unsigned SYM_CNT_W = 10;
  localparam int unsigned BIN_IDX_W = FFT_LOG2;
  localparam int unsigned PAIR_IDX_W = FFT_LOG2 - 1;
  localparam int unsigned PILOT_IDX_W = 4;
  localparam int unsigned EXP_W = 4;
  localparam int unsigned COEF_CODE_W = 2;

  // Alignment buffer depth in pairs, and the lead at which the framer cuts a packet
  localparam int unsigned ALIGN_DEPTH = 1024;
  localparam int unsigned ALIGN_CUT_LEAD = ALIGN_DEPTH - 3;

  // Cycles after a disable in which the units below the framer empty
  localparam int unsigned DRAIN_CYCLES = 1024;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES);

  // Shared block latencies
  localparam int unsigned MUL_LATENCY = 2;
  localparam int unsigned CMUL_LATENCY = 3;
  localparam int unsigned SINCOS_LATENCY = 4;
  localparam int unsigned CORDIC_EXTRA_LATENCY = 2;

  // Complex words, real part in the low half
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] im;
    logic signed [SAMPLE_W-1:0] re;
  } ck_sample_t;

  typedef ck_sample_t [1:0] ck_sample_pair_t;

  typedef struct packed {
    logic signed [DEROT_W-1:0] im;
    logic signed [DEROT_W-1:0] re;
  } ck_derot_t;

  typedef ck_derot_t [1:0] ck_derot_pair_t;

  typedef struct packed {
    logic signed [BIN_W-1:0] im;
    logic signed [BIN_W-1:0] re;
  } ck_bin_t;

  typedef ck_bin_t [1:0] ck_bin_pair_t;

  typedef struct packed {
    logic signed [CHAN_W-1:0] im;
    logic signed [CHAN_W-1:0] re;
  } ck_chan_t;

  typedef ck_chan_t [1:0] ck_chan_pair_t;

  // Window tag
  typedef enum logic [1:0] {
    CK_KIND_LS1  = 2'd0,
    CK_KIND_LS2  = 2'd1,
    CK_KIND_DATA = 2'd2
  } ck_kind_e;

  typedef struct packed {
    logic                 pkt;
    ck_kind_e             kind;
    logic [SYM_CNT_W-1:0] index;
    logic                 last;
    logic                 slip;
    logic [VER_W-1:0]     nco_ver;
  } ck_tag_t;

  // Packet detector settings, used live
  typedef struct packed {
    logic [7:0]  plateau_frac;
    logic [7:0]  plateau_hold;
    logic [10:0] acc_len;
    logic [7:0]  confirm_frac;
    logic [11:0] fall_timeout;
  } ck_det_par_t;

  // Fine timing settings
  typedef struct packed {
    logic [6:0]         nc;
    logic [7:0]         backoff;
    logic signed [11:0] search_offset;
    logic [9:0]         search_len;
    logic [6:0]         tol;
    logic [7:0]         ls2_peak_frac;
  } ck_timing_par_t;

  // Channel estimator settings
  localparam int unsigned SMOOTH_HALF = 8;
  localparam int unsigned SMOOTH_TAP_W = 12;
  localparam int unsigned SMOOTH_TAP_FRAC = 10;
  localparam int unsigned SMOOTH_SETS = 3;
  localparam int unsigned SMOOTH_SET_W = $clog2(SMOOTH_SETS);
  localparam int unsigned SMOOTH_THR_W = 16;
  localparam int unsigned SMOOTH_NUM_THR = SMOOTH_SETS - 1;

  typedef logic [SMOOTH_HALF:0][SMOOTH_TAP_W-1:0] ck_smooth_window_t;
  typedef ck_smooth_window_t [SMOOTH_HALF:0] ck_smooth_set_t;

  typedef struct packed {
    logic                                        smooth_en;
    logic [SMOOTH_NUM_THR-1:0][SMOOTH_THR_W-1:0] smooth_thr;
    ck_smooth_set_t [SMOOTH_SETS-1:0]            smooth_taps;
  } ck_chest_par_t;

  // Pilot tracker settings
  typedef struct packed {
    logic [3:0] phase_gain;
    logic [3:0] freq_gain;
    logic [3:0] slope_gain;
    logic [3:0] rate_gain;
    logic       nco_en;
    logic       slip_en;
  } ck_track_par_t;

  // Equalizer settings
  typedef struct packed {
    logic [7:0] out_scale;
    logic [7:0] weight_scale;
  } ck_eq_par_t;

  // Per-packet context
  typedef struct packed {
    logic                 cp_long;
    logic [SYM_CNT_W-1:0] num_data;
    logic [FFT_LOG2-1:0]  fft_shift;
    logic [MAX_ANT-1:0]   ant_mask;
    ck_timing_par_t       timing;
    ck_chest_par_t        chest;
    ck_track_par_t        track;
    ck_eq_par_t           eq;
  } ck_ctx_t;

  typedef ck_ctx_t [1:0] ck_ctx_slots_t;

  // Software tables
  typedef logic [SHORT_LEN-1:0][1:0][COEF_CODE_W-1:0] ck_short_coef_t;
  typedef logic [FFT_N-1:0][1:0][COEF_CODE_W-1:0] ck_long_coef_t;
  typedef logic [FFT_N-1:0][1:0] ck_long_qpsk_t;

  typedef struct packed {
    logic [BIN_IDX_W-1:0] bin;
    logic [1:0]           qpsk;
  } ck_pilot_entry_t;

  typedef ck_pilot_entry_t [NUM_PILOTS-1:0] ck_pilot_table_t;
  typedef logic [FFT_N-1:0] ck_pilot_mask_t;

  // Frequency corrections to the derotator
  typedef struct packed {
    logic                    pkt;
    logic signed [NCO_W-1:0] delta;
  } ck_nco_corr_t;

  // Window slip requests to the framer
  typedef struct packed {
    logic pkt;
    logic late;
  } ck_slip_req_t;

  // Output beat
  typedef struct packed {
    logic [WEIGHT_W-1:0] weight;
    logic signed [OUT_W-1:0] q;
    logic signed [OUT_W-1:0] i;
  } ck_lane_t;

  typedef ck_lane_t [1:0] ck_beat_data_t;

  typedef struct packed {
    logic early_end;
    logic pkt_last;
    logic pkt_first;
  } ck_beat_user_t;

  typedef struct packed {
    ck_beat_data_t data;
    logic          last;
    ck_beat_user_t user;
  } ck_axis_beat_t;

  // APB4
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  typedef struct packed {
    logic                    psel;
    logic                    penable;
    logic                    pwrite;
    logic [APB_ADDR_W-1:0]   paddr;
    logic [APB_DATA_W-1:0]   pwdata;
    logic [APB_DATA_W/8-1:0] pstrb;
    logic [2:0]              pprot;
  } ck_apb_req_t;

  typedef struct packed {
    logic                  pready;
    logic [APB_DATA_W-1:0] prdata;
    logic                  pslverr;
  } ck_apb_rsp_t;

  // Events and results collected by the registers
  localparam int unsigned FAIL_CODE_W = 3;

  typedef struct packed {
    logic                      detect;
    logic                      false_trig;
    logic                      sync_fail;
    logic                      pkt_done;
    logic                      drop;
    logic                      fft_ovf;
    logic                      valid_mismatch;
    logic                      early_end_lost;
    logic                      align_overrun;
    logic [MAX_ANT-1:0]        saturated;
    logic                      coarse_valid;
    logic signed [ANGLE_W-1:0] coarse_angle;
    logic                      residual_valid;
    logic signed [NCO_W-1:0]   residual_delta;
    logic                      decision_valid;
    logic [FAIL_CODE_W-1:0]    fail_code;
    logic [SIDX_W-1:0]         theta1;
    logic [SIDX_W-1:0]         theta2;
    logic [SIDX_W-1:0]         estimate;
    logic                      exp_valid;
    logic [EXP_W-1:0]          block_exp;
    logic                      slip_early;
    logic                      slip_late;
    logic                      smooth_valid;
    logic [SMOOTH_SET_W-1:0]   smooth_set;
    logic [2:0]                seq_state;
  } ck_status_t;

  // Correlator coefficient code: bit 1 is the sign, bit 0 selects magnitude 3
  function automatic logic signed [2:0] coef_value(input logic [COEF_CODE_W-1:0] code);
    logic signed [2:0] magnitude;
    magnitude = code[0] ? 3'sd3 : 3'sd1;
    return code[1] ? -magnitude : magnitude;
  endfunction

  // Symbol period in samples
  function automatic logic [10:0] symbol_period(input logic cp_long);
    return cp_long ? 11'd640 : 11'd576;
  endfunction

endpackage
