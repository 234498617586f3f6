// Channel estimate datapath of one antenna

module ck_chest_antenna
  import ck_pkg::*;
#(
    parameter type bin_t = ck_bin_t,
    parameter type chan_t = ck_chan_t,
    parameter int unsigned TERM_W = 22,
    parameter int unsigned SPREAD_W = 33
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                ls2,
    input  bin_t        [             1:0]      bin_pair,
    input  logic        [             1:0][1:0] flip,
    input  logic        [             1:0]      used,
    input  logic        [             1:0]      term_valid,
    input  logic                                window_valid,
    input  logic signed [     ANGLE_W-1:0]      rot_cos     [2],
    input  logic signed [     ANGLE_W-1:0]      rot_sin     [2],
    input  logic signed [     ANGLE_W-1:0]      back_cos    [2],
    input  logic signed [     ANGLE_W-1:0]      back_sin    [2],
    input  logic signed [SMOOTH_TAP_W-1:0]      coef        [2][SMOOTH_HALF+1],
    input  logic        [ SMOOTH_HALF-1:0]      keep_low    [2],
    input  logic        [ SMOOTH_HALF-1:0]      keep_high   [2],
    input  logic        [             1:0]      near_valid,
    input  logic        [             1:0]      far_valid,
    output logic signed [      TERM_W-1:0]      term_re     [2],
    output logic signed [      TERM_W-1:0]      term_im     [2],
    output logic signed [    SPREAD_W-1:0]      near_re     [2],
    output logic signed [    SPREAD_W-1:0]      near_im     [2],
    output logic signed [    SPREAD_W-1:0]      far_re      [2],
    output logic signed [    SPREAD_W-1:0]      far_im      [2],
    output chan_t       [             1:0]      final_pair,
    input  logic                                ram_wr_en,
    input  logic                                ram_wr_final,
    input  logic        [  PAIR_IDX_W-1:0]      ram_wr_addr,
    input  logic                                ram_rd_en,
    input  logic        [  PAIR_IDX_W-1:0]      ram_rd_addr,
    output chan_t       [             1:0]      ram_rd_data
);

  // Word widths
  localparam int unsigned PROD_W = BIN_W + 2;
  localparam int unsigned EST_W = CHAN_W;
  localparam int unsigned COS_W = ANGLE_W;
  localparam int unsigned SUM_TERM_W = PROD_W + EST_W + 1;
  localparam int unsigned ROT_PROD_W = EST_W + COS_W + 1;
  localparam int unsigned FLAT_W = CHAN_W + 1;
  localparam int unsigned BACK_PROD_W = FLAT_W + COS_W + 1;
  localparam int unsigned ROT_SHIFT = COS_W - 2;
  localparam int unsigned TERM_SHIFT = 12;
  localparam int unsigned SQUARE_W = 2 * EST_W + 1;
  localparam int unsigned WINDOW_PAIRS = SMOOTH_HALF + 1;
  localparam int unsigned WINDOW_BINS = 2 * SMOOTH_HALF + 1;
  localparam int unsigned WORD_W = $bits(chan_t) * 2;
  localparam logic [SUM_TERM_W-1:0] TERM_ROUND = SUM_TERM_W'(1) << (TERM_SHIFT - 1);
  localparam logic [ROT_PROD_W-1:0] ROT_ROUND = ROT_PROD_W'(1) << (ROT_SHIFT - 1);
  localparam logic [BACK_PROD_W-1:0] BACK_ROUND = BACK_PROD_W'(1) << (ROT_SHIFT - 1);

  // Complex values of this datapath
  typedef struct packed {
    logic signed [PROD_W-1:0] im;
    logic signed [PROD_W-1:0] re;
  } prod_t;

  typedef struct packed {
    logic signed [EST_W-1:0] im;
    logic signed [EST_W-1:0] re;
  } est_t;

  typedef struct packed {
    logic signed [FLAT_W-1:0] im;
    logic signed [FLAT_W-1:0] re;
  } flat_t;

  typedef chan_t [1:0] chan_pair_t;

  chan_t [1:0] raw_q;
  prod_t [1:0] prod_q;
  est_t [1:0] raw_est_q;
  est_t [1:0] est_q;
  prod_t [1:0] prod_late_q;
  est_t [1:0] raw_late_q;
  est_t est_prev_q;
  prod_t [1:0] oper_a_q;
  est_t [1:0] oper_b_q;
  est_t [1:0] lag_now_q;
  est_t [1:0] lag_before_q;
  logic signed [SQUARE_W-1:0] far_sum_re[2];
  logic signed [SQUARE_W-1:0] far_sum_im[2];
  logic signed [SUM_TERM_W-1:0] sum_re[2];
  logic signed [SUM_TERM_W-1:0] sum_im[2];
  logic signed [ROT_PROD_W-1:0] rot_re[2];
  logic signed [ROT_PROD_W-1:0] rot_im[2];
  flat_t [1:0] window_q[WINDOW_PAIRS];
  logic signed [FLAT_W-1:0] smooth_re[2];
  logic signed [FLAT_W-1:0] smooth_im[2];
  logic signed [BACK_PROD_W-1:0] back_re[2];
  logic signed [BACK_PROD_W-1:0] back_im[2];
  logic signed [FLAT_W-1:0] window_re[2*WINDOW_PAIRS];
  logic signed [FLAT_W-1:0] window_im[2*WINDOW_PAIRS];
  logic [1:0] flat_fits;
  flat_t [1:0] flat;
  logic [WORD_W-1:0] ram_wr_data;
  logic [WORD_W-1:0] ram_rd_word;

  // Register the raw estimate read back for the LS2 pass
  always_ff @(posedge clk) begin
    raw_q <= ram_rd_data;
  end

  // Remove the QPSK signs
  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < 2; e++) begin
      prod_q[e] <= strip_qpsk(bin_pair[e], flip[e]);
      raw_est_q[e] <= '{re: raw_q[e].re, im: raw_q[e].im};
    end
  end

  // Form the raw estimate (LS1) or the average (LS2)
  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < 2; e++) begin
      if (!used[e]) begin
        est_q[e] <= '0;
      end else if (ls2) begin
        est_q[e].re <= average(raw_est_q[e].re, prod_q[e].re);
        est_q[e].im <= average(raw_est_q[e].im, prod_q[e].im);
      end else begin
        est_q[e].re <= halve(prod_q[e].re);
        est_q[e].im <= halve(prod_q[e].im);
      end
    end
    prod_late_q <= prod_q;
    raw_late_q  <= raw_est_q;
    est_prev_q  <= est_q[1];
  end

  // Pick the operands of the phase sums
  // LS1 multiplies neighbours (2m+1 by 2m and 2m by 2m-1), LS2 multiplies
  // both symbols of one bin.
  always_ff @(posedge clk) begin
    if (ls2) begin
      oper_a_q <= prod_late_q;
      oper_b_q <= raw_late_q;
    end else begin
      oper_a_q[0] <= '{re: PROD_W'(est_q[1].re) <<< 1, im: PROD_W'(est_q[1].im) <<< 1};
      oper_a_q[1] <= '{re: PROD_W'(est_q[0].re) <<< 1, im: PROD_W'(est_q[0].im) <<< 1};
      oper_b_q[0] <= est_q[0];
      oper_b_q[1] <= est_prev_q;
    end
  end

  // Pair each raw estimate with the one two bins below, in the same lane
  always_ff @(posedge clk) begin
    lag_now_q <= est_q;
    lag_before_q <= lag_now_q;
  end

  for (genvar e = 0; e < 2; e++) begin : g_lane
    // Multiply by the conjugate of the earlier estimate
    // The term's rounding constant rides in the sum.
    ck_chest_dot #(
        .NUM_TERMS(2),
        .A_W      (PROD_W),
        .B_W      (EST_W),
        .SUM_W    (SUM_TERM_W),
        .ADDEND   (TERM_ROUND)
    ) u_sum_re (
        .clk(clk),
        .a  ('{oper_a_q[e].re, oper_a_q[e].im}),
        .b  ('{oper_b_q[e].re, oper_b_q[e].im}),
        .sum(sum_re[e])
    );

    ck_chest_dot #(
        .NUM_TERMS(2),
        .A_W      (PROD_W),
        .B_W      (EST_W),
        .SUM_W    (SUM_TERM_W),
        .NEGATE   (2'b10),
        .ADDEND   (TERM_ROUND)
    ) u_sum_im (
        .clk(clk),
        .a  ('{oper_a_q[e].im, oper_a_q[e].re}),
        .b  ('{oper_b_q[e].re, oper_b_q[e].im}),
        .sum(sum_im[e])
    );

    always_ff @(posedge clk) begin
      if (term_valid[e]) begin
        term_re[e] <= TERM_W'(sum_re[e] >>> TERM_SHIFT);
        term_im[e] <= TERM_W'(sum_im[e] >>> TERM_SHIFT);
      end else begin
        term_re[e] <= '0;
        term_im[e] <= '0;
      end
    end

    // Keep the exact neighbour products of the LS1 pass
    // The phase sum multiplies twice the later estimate and carries its
    // rounding constant, both of which come off here.
    always_ff @(posedge clk) begin
      near_re[e] <= near_valid[e] ? SPREAD_W'((sum_re[e] - $signed(TERM_ROUND)) >>> 1) : '0;
      near_im[e] <= near_valid[e] ? SPREAD_W'((sum_im[e] - $signed(TERM_ROUND)) >>> 1) : '0;
    end

    // Correlate at a distance of two bins
    ck_chest_dot #(
        .NUM_TERMS(2),
        .A_W      (EST_W),
        .B_W      (EST_W),
        .SUM_W    (SQUARE_W)
    ) u_far_re (
        .clk(clk),
        .a  ('{lag_now_q[e].re, lag_now_q[e].im}),
        .b  ('{lag_before_q[e].re, lag_before_q[e].im}),
        .sum(far_sum_re[e])
    );

    ck_chest_dot #(
        .NUM_TERMS(2),
        .A_W      (EST_W),
        .B_W      (EST_W),
        .SUM_W    (SQUARE_W),
        .NEGATE   (2'b10)
    ) u_far_im (
        .clk(clk),
        .a  ('{lag_now_q[e].im, lag_now_q[e].re}),
        .b  ('{lag_before_q[e].re, lag_before_q[e].im}),
        .sum(far_sum_im[e])
    );

    always_ff @(posedge clk) begin
      far_re[e] <= far_valid[e] ? SPREAD_W'(far_sum_re[e]) : '0;
      far_im[e] <= far_valid[e] ? SPREAD_W'(far_sum_im[e]) : '0;
    end

    // Remove the phase slope
    ck_chest_dot #(
        .NUM_TERMS(2),
        .A_W      (EST_W),
        .B_W      (COS_W),
        .SUM_W    (ROT_PROD_W),
        .NEGATE   (2'b10),
        .ADDEND   (ROT_ROUND)
    ) u_rot_re (
        .clk(clk),
        .a  ('{est_q[e].re, est_q[e].im}),
        .b  ('{rot_cos[e], rot_sin[e]}),
        .sum(rot_re[e])
    );

    ck_chest_dot #(
        .NUM_TERMS(2),
        .A_W      (EST_W),
        .B_W      (COS_W),
        .SUM_W    (ROT_PROD_W),
        .ADDEND   (ROT_ROUND)
    ) u_rot_im (
        .clk(clk),
        .a  ('{est_q[e].re, est_q[e].im}),
        .b  ('{rot_sin[e], rot_cos[e]}),
        .sum(rot_im[e])
    );

    assign flat[e].re = FLAT_W'(rot_re[e] >>> ROT_SHIFT);
    assign flat[e].im = FLAT_W'(rot_im[e] >>> ROT_SHIFT);
    assign flat_fits[e] = fits_flat(
        rot_re[e][ROT_PROD_W-1:ROT_SHIFT+FLAT_W-1]
    ) && fits_flat(
        rot_im[e][ROT_PROD_W-1:ROT_SHIFT+FLAT_W-1]
    );
  end

  // Shift the derotated pairs through the window
  always_ff @(posedge clk) begin
    if (window_valid) begin
      window_q[0] <= flat;
    end else begin
      window_q[0] <= '0;
    end
    for (int unsigned p = 1; p < WINDOW_PAIRS; p++) begin
      window_q[p] <= window_q[p-1];
    end
  end

  // Lay the window out in bin order, oldest first
  always_comb begin
    for (int unsigned p = 0; p < WINDOW_PAIRS; p++) begin
      for (int unsigned e = 0; e < 2; e++) begin
        window_re[2*p+e] = window_q[WINDOW_PAIRS-1-p][e].re;
        window_im[2*p+e] = window_q[WINDOW_PAIRS-1-p][e].im;
      end
    end
  end

  // Smooth each lane around its centre bin
  for (genvar e = 0; e < 2; e++) begin : g_smooth
    logic signed [FLAT_W-1:0] lane_re[WINDOW_BINS];
    logic signed [FLAT_W-1:0] lane_im[WINDOW_BINS];

    for (genvar i = 0; i < WINDOW_BINS; i++) begin : g_tap
      assign lane_re[i] = window_re[i+e];
      assign lane_im[i] = window_im[i+e];
    end

    ck_chest_fir #(
        .IN_W    (FLAT_W),
        .RESULT_W(FLAT_W)
    ) u_fir (
        .clk   (clk),
        .in_re (lane_re),
        .in_im (lane_im),
        .coef  (coef[e]),
        .keep_low (keep_low[e]),
        .keep_high(keep_high[e]),
        .out_re(smooth_re[e]),
        .out_im(smooth_im[e])
    );

    // Restore the phase slope
    ck_chest_dot #(
        .NUM_TERMS(2),
        .A_W      (FLAT_W),
        .B_W      (COS_W),
        .SUM_W    (BACK_PROD_W),
        .ADDEND   (BACK_ROUND)
    ) u_back_re (
        .clk(clk),
        .a  ('{smooth_re[e], smooth_im[e]}),
        .b  ('{back_cos[e], back_sin[e]}),
        .sum(back_re[e])
    );

    ck_chest_dot #(
        .NUM_TERMS(2),
        .A_W      (FLAT_W),
        .B_W      (COS_W),
        .SUM_W    (BACK_PROD_W),
        .NEGATE   (2'b10),
        .ADDEND   (BACK_ROUND)
    ) u_back_im (
        .clk(clk),
        .a  ('{smooth_im[e], smooth_re[e]}),
        .b  ('{back_cos[e], back_sin[e]}),
        .sum(back_im[e])
    );

    always_ff @(posedge clk) begin
      final_pair[e].re <= clip_back(back_re[e]);
      final_pair[e].im <= clip_back(back_im[e]);
    end
  end

  // Channel SRAM
  assign ram_wr_data = ram_wr_final ? WORD_W'(final_pair) : WORD_W'(est_q);
  assign ram_rd_data = chan_pair_t'(ram_rd_word);

  ck_ram_1r1w #(
      .DEPTH(PAIRS_PER_SYMBOL),
      .WIDTH(WORD_W)
  ) u_chan_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_word)
  );

  // Multiply by the conjugate QPSK sign pair, swaps and negations only
  function automatic prod_t strip_qpsk(input bin_t value, input logic [1:0] sign);
    logic signed [PROD_W-1:0] value_re;
    logic signed [PROD_W-1:0] value_im;
    logic signed [PROD_W-1:0] i_re;
    logic signed [PROD_W-1:0] i_im;
    logic signed [PROD_W-1:0] q_re;
    logic signed [PROD_W-1:0] q_im;
    prod_t result;
    value_re = PROD_W'(value.re);
    value_im = PROD_W'(value.im);
    i_re = sign[0] ? -value_re : value_re;
    i_im = sign[0] ? -value_im : value_im;
    q_re = sign[1] ? -value_re : value_re;
    q_im = sign[1] ? -value_im : value_im;
    result.re = i_re + q_im;
    result.im = i_im - q_re;
    return result;
  endfunction

  // Halve with rounding half up, then saturate
  function automatic logic signed [EST_W-1:0] halve(input logic signed [PROD_W-1:0] value);
    logic signed [PROD_W-1:0] rounded;
    rounded = (value + PROD_W'(1)) >>> 1;
    return clip_est(rounded);
  endfunction

  // Average the LS1 estimate with the sign-free LS2 product
  function automatic logic signed [EST_W-1:0] average(input logic signed [EST_W-1:0] raw,
                                                      input logic signed [PROD_W-1:0] value);
    logic signed [PROD_W:0] total;
    total = ((PROD_W + 1)'(raw) <<< 1) + (PROD_W + 1)'(value) + (PROD_W + 1)'(2);
    return clip_est(PROD_W'(total >>> 2));
  endfunction

  function automatic logic signed [EST_W-1:0] clip_est(input logic signed [PROD_W-1:0] value);
    logic [PROD_W-EST_W:0] top;
    top = value[PROD_W-1:EST_W-1];
    if (top == '0 || top == '1) begin
      return $signed(value[EST_W-1:0]);
    end
    return value[PROD_W-1] ? $signed(
        {1'b1, {(EST_W - 1) {1'b0}}}
    ) : $signed(
        {1'b0, {(EST_W - 1) {1'b1}}}
    );
  endfunction

  // Drop the rotation fraction of a restored value and saturate
  function automatic logic signed [CHAN_W-1:0] clip_back(
      input logic signed [BACK_PROD_W-1:0] value);
    logic signed [BACK_PROD_W-ROT_SHIFT-1:0] shifted;
    logic [BACK_PROD_W-ROT_SHIFT-CHAN_W:0] top;
    shifted = (BACK_PROD_W - ROT_SHIFT)'(value >>> ROT_SHIFT);
    top = shifted[BACK_PROD_W-ROT_SHIFT-1:CHAN_W-1];
    if (top == '0 || top == '1) begin
      return $signed(shifted[CHAN_W-1:0]);
    end
    return shifted[BACK_PROD_W-ROT_SHIFT-1] ? $signed(
        {1'b1, {(CHAN_W - 1) {1'b0}}}
    ) : $signed(
        {1'b0, {(CHAN_W - 1) {1'b1}}}
    );
  endfunction

  // Check that the bits above a derotated value are its sign
  function automatic logic fits_flat(input logic [ROT_PROD_W-ROT_SHIFT-FLAT_W:0] top);
    return top == '0 || top == '1;
  endfunction

  // Parameter checks
  if (SMOOTH_HALF % 2 != 0) begin : g_half_check
    $error("ck_chest_antenna: the window of pairs needs an even half-width");
  end

  // Rotation never grows the estimate past the window width
  for (genvar e = 0; e < 2; e++) begin : g_checks
    assert property (@(posedge clk) disable iff (!rst_n) window_valid |-> flat_fits[e])
    else $error("ck_chest_antenna: derotated estimate overflows");
  end

endmodule
