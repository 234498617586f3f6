// Register map

package ck_regs_pkg;
  import ck_pkg::*;

  // Control and status addresses
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMMIT = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATE = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_EN = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_PENDING = 12'h018;

  // Staged setting addresses
  localparam logic [APB_ADDR_W-1:0] ADDR_PKT = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_FFT = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_TIMING0 = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_TIMING1 = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRACK = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_EQ = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_SMOOTH = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_SMOOTH_THR = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] ADDR_SMOOTH_TAP = 12'h180;
  localparam logic [APB_ADDR_W-1:0] ADDR_SMOOTH_SET_TAP = 12'h800;
  localparam logic [APB_ADDR_W-1:0] ADDR_DET0 = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] ADDR_DET1 = 12'h0C4;

  // Result and counter addresses
  localparam logic [APB_ADDR_W-1:0] ADDR_RES_COARSE = 12'h100;
  localparam logic [APB_ADDR_W-1:0] ADDR_RES_RESIDUAL = 12'h104;
  localparam logic [APB_ADDR_W-1:0] ADDR_RES_THETA1 = 12'h108;
  localparam logic [APB_ADDR_W-1:0] ADDR_RES_THETA2 = 12'h10C;
  localparam logic [APB_ADDR_W-1:0] ADDR_RES_ESTIMATE = 12'h110;
  localparam logic [APB_ADDR_W-1:0] ADDR_RES_EXP = 12'h114;
  localparam logic [APB_ADDR_W-1:0] ADDR_RES_SLIPS = 12'h118;
  localparam logic [APB_ADDR_W-1:0] ADDR_RES_FAIL = 12'h11C;
  localparam logic [APB_ADDR_W-1:0] ADDR_RES_SMOOTH = 12'h120;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_CLEAR = 12'h13C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_BASE = 12'h140;

  // Table addresses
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
  localparam int unsigned SMOOTH_WINDOWS = SMOOTH_HALF + 1;
  localparam int unsigned TAP_NUMBER_W = 4;
  localparam int unsigned TAP_WINDOW_W = 4;
  localparam int unsigned TAP_INDEX_W = TAP_WINDOW_W + TAP_NUMBER_W;
  localparam int unsigned SET_TAP_WORDS = (SMOOTH_SETS - 1) * SMOOTH_WINDOWS * SMOOTH_WINDOWS;
  localparam int unsigned SET_TAP_INDEX_W = $clog2(SET_TAP_WORDS);

  // Table address ends, one past the last word
  localparam logic [APB_ADDR_W-1:0] ADDR_SHORT_END = ADDR_SHORT_BASE + APB_ADDR_W'(SHORT_WORDS * 4);
  localparam logic [APB_ADDR_W-1:0] ADDR_LONG_END = ADDR_LONG_BASE + APB_ADDR_W'(LONG_WORDS * 4);
  localparam logic [APB_ADDR_W-1:0] ADDR_QPSK_END = ADDR_QPSK_BASE + APB_ADDR_W'(QPSK_WORDS * 4);
  localparam logic [APB_ADDR_W-1:0] ADDR_PILOT_END = ADDR_PILOT_BASE + APB_ADDR_W'(NUM_PILOTS * 4);
  localparam logic [APB_ADDR_W-1:0] ADDR_SMOOTH_TAP_END =
      ADDR_SMOOTH_TAP + APB_ADDR_W'(SMOOTH_WINDOWS << (TAP_NUMBER_W + 2));
  localparam logic [APB_ADDR_W-1:0] ADDR_SMOOTH_SET_TAP_END =
      ADDR_SMOOTH_SET_TAP + APB_ADDR_W'(SET_TAP_WORDS * 4);

  // Sticky status bits, bit 0 last
  typedef struct packed {
    logic align_overrun;
    logic detect;
    logic false_trig;
    logic pkt_done;
    logic early_end_lost;
    logic valid_mismatch;
    logic fft_ovf;
    logic drop;
    logic sync_fail;
    logic cfg_error;
  } ck_reg_status_t;

  localparam int unsigned STATUS_W = $bits(ck_reg_status_t);

  // Event counters, then one saturation counter per antenna
  localparam int unsigned CNT_W = 32;
  localparam int unsigned CNT_DETECT = 0;
  localparam int unsigned CNT_FALSE_TRIG = 1;
  localparam int unsigned CNT_SYNC_FAIL = 2;
  localparam int unsigned CNT_PACKET = 3;
  localparam int unsigned CNT_DROP = 4;
  localparam int unsigned CNT_MISMATCH = 5;
  localparam int unsigned CNT_ALIGN_OVERRUN = 6;
  localparam int unsigned NUM_EVENT_COUNTERS = 7;
  localparam int unsigned CNT_SAT_BASE = 8;
  localparam int unsigned NUM_COUNTERS = CNT_SAT_BASE + MAX_ANT;
  localparam int unsigned COUNTER_SLOTS = 16;
  localparam int unsigned COUNTER_INDEX_W = $clog2(COUNTER_SLOTS);
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_END = ADDR_CNT_BASE + APB_ADDR_W'(NUM_COUNTERS * 4);
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_GAP =
      ADDR_CNT_BASE + APB_ADDR_W'(NUM_EVENT_COUNTERS * 4);
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_SAT = ADDR_CNT_BASE + APB_ADDR_W'(CNT_SAT_BASE * 4);

  // Per-packet results
  localparam int unsigned SLIP_COUNT_W = 8;

  typedef struct packed {
    logic signed [ANGLE_W-1:0] coarse;
    logic signed [NCO_W-1:0]   residual;
    logic [SIDX_W-1:0]         theta1;
    logic [SIDX_W-1:0]         theta2;
    logic [SIDX_W-1:0]         estimate;
    logic [FAIL_CODE_W-1:0]    fail_code;
    logic [EXP_W-1:0]          block_exp;
    logic [SLIP_COUNT_W-1:0]   slips_early;
    logic [SLIP_COUNT_W-1:0]   slips_late;
    logic [SMOOTH_SET_W-1:0]   smooth_set;
  } ck_reg_results_t;

  // One register write, already checked against the map
  typedef struct packed {
    logic                    valid;
    logic [APB_DATA_W-1:0]   data;
    logic [APB_DATA_W/8-1:0] strobe;
  } ck_reg_write_t;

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

endpackage
