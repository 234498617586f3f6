// Packet detector definitions

package ck_detect_pkg;

  // Delay-and-correlate words
  localparam int unsigned DET_LAG = 64;
  localparam int unsigned DET_LINE_PAIRS = DET_LAG / 2;
  localparam int unsigned DET_PRODUCT_SHIFT = 4;
  localparam int unsigned DET_P_W = 29;
  localparam int unsigned DET_RW_W = 28;
  localparam int unsigned DET_R_W = DET_RW_W + 1;
  localparam int unsigned DET_SHIFT_W = 5;

  // Normalized plateau test
  localparam int unsigned DET_NORM_W = 11;
  localparam int unsigned DET_NORM_P_W = DET_NORM_W + 1;
  localparam int unsigned DET_PLATEAU_SHIFT = 10;

  // Short-sequence confirm
  localparam int unsigned DET_HALF_TAPS = 32;
  localparam int unsigned DET_TRIPLE_W = 14;

  // Three times a sample, kept beside the history for the correlator taps of magnitude 3
  typedef struct packed {
    logic signed [DET_TRIPLE_W-1:0] im;
    logic signed [DET_TRIPLE_W-1:0] re;
  } det_triple_t;
  localparam int unsigned DET_CORR_W = 20;
  localparam int unsigned DET_CONFIRM_SHIFT = 9;
  localparam int unsigned DET_COEF_POWER_W = 11;

  // Cycle after a pair enters the detector at which both decisions of the pair are ready
  localparam int unsigned DET_DECISION_STAGE = 20;

  // Accumulation and angle
  localparam int unsigned DET_ACC_NORM_W = 15;
  localparam int unsigned DET_TERM_W = 18;
  localparam int unsigned DET_ACC_W = 29;
  localparam int unsigned DET_CORDIC_SHIFT = 9;
  localparam int unsigned DET_CORDIC_IN_W = 20;
  localparam int unsigned DET_CORDIC_ITER = 16;
  localparam int unsigned DET_INCR_SHIFT = 10;

  // Shift that brings a non-negative value to at most target bits
  function automatic logic [DET_SHIFT_W-1:0] norm_shift(input logic [31:0] value,
                                                        input int unsigned target);
    int unsigned length;
    length = 0;
    for (int unsigned i = 0; i < 32; i++) begin
      if (value[i]) begin
        length = i + 1;
      end
    end
    return length > target ? DET_SHIFT_W'(length - target) : '0;
  endfunction

endpackage
