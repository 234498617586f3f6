// Smoothing filter, one bin lane

module ck_chest_fir
  import ck_pkg::*;
#(
    parameter int unsigned IN_W = 17,
    parameter int unsigned RESULT_W = 17
) (
    input  logic                           clk,
    input  logic signed [        IN_W-1:0] in_re    [2*SMOOTH_HALF+1],
    input  logic signed [        IN_W-1:0] in_im    [2*SMOOTH_HALF+1],
    input  logic signed [SMOOTH_TAP_W-1:0] coef     [  SMOOTH_HALF+1],
    input  logic        [ SMOOTH_HALF-1:0] keep_low,
    input  logic        [ SMOOTH_HALF-1:0] keep_high,
    output logic signed [    RESULT_W-1:0] out_re,
    output logic signed [    RESULT_W-1:0] out_im
);

  localparam int unsigned NUM_TAPS = SMOOTH_HALF + 1;
  localparam int unsigned CENTER = SMOOTH_HALF;
  localparam int unsigned PAIR_W = IN_W + 1;
  localparam int unsigned SUM_W = 32;
  localparam int unsigned ROUNDED_W = SUM_W - SMOOTH_TAP_FRAC;
  localparam logic [SUM_W-1:0] ROUND_HALF = SUM_W'(1) << (SMOOTH_TAP_FRAC - 1);

  logic signed [PAIR_W-1:0] pair_re_q[NUM_TAPS];
  logic signed [PAIR_W-1:0] pair_im_q[NUM_TAPS];
  logic signed [ SUM_W-1:0] sum_re;
  logic signed [ SUM_W-1:0] sum_im;

  // Fold the window around its centre
  // Past the symmetric half-width only the open side stays, so the same
  // tap then weighs a single bin.
  always_ff @(posedge clk) begin
    pair_re_q[0] <= PAIR_W'(in_re[CENTER]);
    pair_im_q[0] <= PAIR_W'(in_im[CENTER]);
    for (int unsigned j = 1; j < NUM_TAPS; j++) begin
      pair_re_q[j] <= (keep_low[j-1] ? PAIR_W'(in_re[CENTER-j]) : '0)
          + (keep_high[j-1] ? PAIR_W'(in_re[CENTER+j]) : '0);
      pair_im_q[j] <= (keep_low[j-1] ? PAIR_W'(in_im[CENTER-j]) : '0)
          + (keep_high[j-1] ? PAIR_W'(in_im[CENTER+j]) : '0);
    end
  end

  // Weight and sum the folded pairs
  // The rounding constant rides in the sum, so the last stage only clips.
  ck_chest_dot #(
      .NUM_TERMS (NUM_TAPS),
      .A_W       (PAIR_W),
      .B_W       (SMOOTH_TAP_W),
      .SUM_W     (SUM_W),
      .ADDEND    (ROUND_HALF),
      .SPLIT_TREE(1'b1)
  ) u_dot_re (
      .clk(clk),
      .a  (pair_re_q),
      .b  (coef),
      .sum(sum_re)
  );

  ck_chest_dot #(
      .NUM_TERMS (NUM_TAPS),
      .A_W       (PAIR_W),
      .B_W       (SMOOTH_TAP_W),
      .SUM_W     (SUM_W),
      .ADDEND    (ROUND_HALF),
      .SPLIT_TREE(1'b1)
  ) u_dot_im (
      .clk(clk),
      .a  (pair_im_q),
      .b  (coef),
      .sum(sum_im)
  );

  // Drop the tap fraction and saturate
  always_ff @(posedge clk) begin
    out_re <= saturate(ROUNDED_W'(sum_re >>> SMOOTH_TAP_FRAC));
    out_im <= saturate(ROUNDED_W'(sum_im >>> SMOOTH_TAP_FRAC));
  end

  function automatic logic signed [RESULT_W-1:0] saturate(input logic signed [ROUNDED_W-1:0] value);
    logic [ROUNDED_W-RESULT_W:0] top;
    top = value[ROUNDED_W-1:RESULT_W-1];
    if (top == '0 || top == '1) begin
      return $signed(value[RESULT_W-1:0]);
    end
    return value[ROUNDED_W-1] ? $signed(
        {1'b1, {(RESULT_W - 1) {1'b0}}}
    ) : $signed(
        {1'b0, {(RESULT_W - 1) {1'b1}}}
    );
  endfunction

endmodule
