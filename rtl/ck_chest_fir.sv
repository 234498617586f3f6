// Symmetric smoothing filter, one bin lane

module ck_chest_fir
  import ck_pkg::*;
#(
    parameter int unsigned IN_W = 17,
    parameter int unsigned RESULT_W = 17
) (
    input  logic                           clk,
    input  logic signed [        IN_W-1:0] in_re [2*SMOOTH_HALF+1],
    input  logic signed [        IN_W-1:0] in_im [2*SMOOTH_HALF+1],
    input  logic signed [SMOOTH_TAP_W-1:0] coef  [  SMOOTH_HALF+1],
    output logic signed [    RESULT_W-1:0] out_re,
    output logic signed [    RESULT_W-1:0] out_im
);

  localparam int unsigned NUM_TAPS = SMOOTH_HALF + 1;
  localparam int unsigned CENTER = SMOOTH_HALF;
  localparam int unsigned PAIR_W = IN_W + 1;
  localparam int unsigned PROD_W = PAIR_W + SMOOTH_TAP_W;
  localparam int unsigned HALF_SUM_W = PROD_W + 1;
  localparam int unsigned SUM_W = PROD_W + 3;
  localparam int unsigned TAP_FRAC_W = SMOOTH_TAP_W - 2;
  localparam int unsigned ROUND_SHIFT = TAP_FRAC_W;
  localparam int unsigned ROUNDED_W = SUM_W - ROUND_SHIFT;
  localparam logic signed [HALF_SUM_W-1:0] ROUND_HALF = HALF_SUM_W'(1) <<< (ROUND_SHIFT - 1);

  logic signed [PAIR_W-1:0] pair_re_q[NUM_TAPS];
  logic signed [PAIR_W-1:0] pair_im_q[NUM_TAPS];
  logic signed [PROD_W-1:0] prod_re[NUM_TAPS];
  logic signed [PROD_W-1:0] prod_im[NUM_TAPS];
  logic signed [HALF_SUM_W-1:0] low_re_q;
  logic signed [HALF_SUM_W-1:0] low_im_q;
  logic signed [HALF_SUM_W-1:0] high_re_q;
  logic signed [HALF_SUM_W-1:0] high_im_q;
  logic signed [HALF_SUM_W-1:0] edge_re_q;
  logic signed [HALF_SUM_W-1:0] edge_im_q;
  logic signed [ROUNDED_W-1:0] rounded_re_q;
  logic signed [ROUNDED_W-1:0] rounded_im_q;

  // Fold the window around its centre
  always_ff @(posedge clk) begin
    pair_re_q[0] <= PAIR_W'(in_re[CENTER]);
    pair_im_q[0] <= PAIR_W'(in_im[CENTER]);
    for (int unsigned j = 1; j < NUM_TAPS; j++) begin
      pair_re_q[j] <= PAIR_W'(in_re[CENTER-j]) + PAIR_W'(in_re[CENTER+j]);
      pair_im_q[j] <= PAIR_W'(in_im[CENTER-j]) + PAIR_W'(in_im[CENTER+j]);
    end
  end

  // Weight each folded pair
  for (genvar j = 0; j < NUM_TAPS; j++) begin : g_tap
    ck_mul #(
        .A_W(PAIR_W),
        .B_W(SMOOTH_TAP_W)
    ) u_mul_re (
        .clk(clk),
        .a  (pair_re_q[j]),
        .b  (coef[j]),
        .p  (prod_re[j])
    );

    ck_mul #(
        .A_W(PAIR_W),
        .B_W(SMOOTH_TAP_W)
    ) u_mul_im (
        .clk(clk),
        .a  (pair_im_q[j]),
        .b  (coef[j]),
        .p  (prod_im[j])
    );
  end

  // Sum the weighted pairs in two levels
  // The rounding constant rides on the edge tap, so the last stage only clips.
  always_ff @(posedge clk) begin
    low_re_q  <= HALF_SUM_W'(prod_re[0]) + HALF_SUM_W'(prod_re[1]);
    low_im_q  <= HALF_SUM_W'(prod_im[0]) + HALF_SUM_W'(prod_im[1]);
    high_re_q <= HALF_SUM_W'(prod_re[2]) + HALF_SUM_W'(prod_re[3]);
    high_im_q <= HALF_SUM_W'(prod_im[2]) + HALF_SUM_W'(prod_im[3]);
    edge_re_q <= HALF_SUM_W'(prod_re[4]) + ROUND_HALF;
    edge_im_q <= HALF_SUM_W'(prod_im[4]) + ROUND_HALF;
  end

  always_ff @(posedge clk) begin
    rounded_re_q <= ROUNDED_W'((SUM_W'(low_re_q) + SUM_W'(high_re_q) + SUM_W'(edge_re_q))
        >>> ROUND_SHIFT);
    rounded_im_q <= ROUNDED_W'((SUM_W'(low_im_q) + SUM_W'(high_im_q) + SUM_W'(edge_im_q))
        >>> ROUND_SHIFT);
  end

  // Saturate
  always_ff @(posedge clk) begin
    out_re <= saturate(rounded_re_q);
    out_im <= saturate(rounded_im_q);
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

  // Parameter checks
  if (SMOOTH_HALF != 4) begin : g_half_check
    $error("ck_chest_fir: the sum tree is built for half-width 4");
  end

endmodule
