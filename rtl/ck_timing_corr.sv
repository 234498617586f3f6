// Fine timing long-sequence correlator

module ck_timing_corr
  import ck_pkg::*;
#(
    parameter type         pair_t      = ck_derot_pair_t,
    parameter int unsigned Q_W         = 6,
    parameter int unsigned QUANT_SHIFT = 5,
    parameter int unsigned CORR_W      = 18
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   in_valid,
    input  logic          [PIDX_W-1:0]             in_pidx,
    input  pair_t                                  in_data,
    input  ck_long_coef_t                          coef,
    output logic                                   out_valid,
    output logic          [PIDX_W-1:0]             out_pidx,
    output logic          [       1:0][CORR_W-1:0] out_re,
    output logic          [       1:0][CORR_W-1:0] out_im
);

  localparam int unsigned WINDOW_PAIRS = FFT_N / 2 + 1;
  localparam int unsigned NUM_LEAVES = FFT_N / 2;
  localparam int unsigned PROD_W = Q_W + 2;
  localparam int unsigned LEAF_W = PROD_W + 2;
  localparam int unsigned TREE_LATENCY = ($clog2(NUM_LEAVES) + 1) / 2;
  localparam int unsigned LATENCY = 3 + TREE_LATENCY;
  localparam logic signed [CORR_W-1:0] CORR_MAX = CORR_W'(FFT_N * 2 * 3 * (1 << (Q_W - 1)));
  localparam logic signed [Q_W-1:0] Q_MAX = {1'b0, {(Q_W - 1) {1'b1}}};
  localparam logic signed [Q_W-1:0] Q_MIN = $signed({1'b1, {(Q_W - 1) {1'b0}}});

  // A quantized sample holds the real part in element 0
  typedef logic [1:0][Q_W-1:0] quant_t;
  typedef quant_t [1:0] quant_pair_t;

  quant_pair_t                                                quant;
  quant_pair_t                                                quant_q;
  logic                                                       quant_valid;
  logic        [      PIDX_W-1:0]                             quant_pidx;
  quant_pair_t [WINDOW_PAIRS-1:0]                             window;
  logic                                                       window_valid;
  logic        [      PIDX_W-1:0]                             window_pidx;
  quant_t      [         FFT_N:0]                             samples;
  logic        [         FFT_N:0][           1:0][PROD_W-1:0] single;
  logic        [         FFT_N:0][           1:0][PROD_W-1:0] triple;
  logic        [             1:0][NUM_LEAVES-1:0][LEAF_W-1:0] leaf_re;
  logic        [             1:0][NUM_LEAVES-1:0][LEAF_W-1:0] leaf_im;
  logic                                                       leaf_valid;
  logic        [      PIDX_W-1:0]                             leaf_pidx;
  logic        [TREE_LATENCY-1:0]                             tree_valid;
  logic        [TREE_LATENCY-1:0][    PIDX_W-1:0]             tree_pidx;

  // Round and saturate one component to Q_W bits
  function automatic logic signed [Q_W-1:0] quantize(input logic signed [DEROT_W-1:0] value);
    logic signed [DEROT_W:0] rounded;
    rounded = ((DEROT_W + 1)'(value) + (DEROT_W + 1)'(1 << (QUANT_SHIFT - 1))) >>> QUANT_SHIFT;
    if (rounded > (DEROT_W + 1)'(Q_MAX)) begin
      return Q_MAX;
    end
    if (rounded < (DEROT_W + 1)'(Q_MIN)) begin
      return Q_MIN;
    end
    return Q_W'(rounded);
  endfunction

  // Scale a sample part by a coefficient part in ones' complement
  // A negated product is left one below its value and the leaf adds the missing one.
  function automatic logic [PROD_W-1:0] scale(input logic [COEF_CODE_W-1:0] code,
                                              input logic negate, input logic [PROD_W-1:0] one_time,
                                              input logic [PROD_W-1:0] three_times);
    return (code[0] ? three_times : one_time) ^ {PROD_W{code[1] ^ negate}};
  endfunction

  // Add four products and their negation carries
  function automatic logic [LEAF_W-1:0] leaf_sum(input logic [3:0][PROD_W-1:0] terms,
                                                 input logic [3:0] carries);
    logic [LEAF_W-1:0] total;
    total = LEAF_W'(carries[0]) + LEAF_W'(carries[1]) + LEAF_W'(carries[2]) + LEAF_W'(carries[3]);
    for (int t = 0; t < 4; t++) begin
      total = total + $unsigned(LEAF_W'($signed(terms[t])));
    end
    return total;
  endfunction

  // Quantize the incoming pair
  always_comb begin
    for (int e = 0; e < 2; e++) begin
      quant[e][0] = $unsigned(quantize(in_data[e].re));
      quant[e][1] = $unsigned(quantize(in_data[e].im));
    end
  end

  always_ff @(posedge clk) begin
    quant_q <= quant;
    quant_pidx <= in_pidx;
  end

  // Shift the window on every sample pair
  // Element 0 holds the newest pair, so the window's first sample is in the top element.
  always_ff @(posedge clk) begin
    if (quant_valid) begin
      window[0] <= quant_q;
      for (int unsigned p = 1; p < WINDOW_PAIRS; p++) begin
        window[p] <= window[p-1];
      end
    end
    window_pidx <= quant_pidx - PIDX_W'(FFT_N / 2);
  end

  // Number the window's samples from the oldest
  for (genvar i = 0; i <= FFT_N; i++) begin : g_sample
    localparam int unsigned AGE = WINDOW_PAIRS - 1 - unsigned'(i) / 2;

    assign samples[i] = window[AGE][i%2];
  end

  // Triple every window sample once for all taps
  for (genvar i = 0; i <= FFT_N; i++) begin : g_triple
    for (genvar part = 0; part < 2; part++) begin : g_part
      assign single[i][part] = $unsigned(PROD_W'($signed(samples[i][part])));
      assign triple[i][part] = single[i][part] + {single[i][part][PROD_W-2:0], 1'b0};
    end
  end

  // Multiply by conj(c(n)) and add tap pairs
  // Leaf k holds taps 2k and 2k+1. The even position starts at sample 0 of the window and the
  // odd one a sample later.
  for (genvar k = 0; k < NUM_LEAVES; k++) begin : g_leaf
    for (genvar e = 0; e < 2; e++) begin : g_position
      logic [3:0][PROD_W-1:0] re_terms;
      logic [3:0][PROD_W-1:0] im_terms;
      logic [3:0]             re_carries;
      logic [3:0]             im_carries;

      for (genvar t = 0; t < 2; t++) begin : g_tap
        localparam int unsigned N = 2 * k + t;
        localparam int unsigned I = N + e;

        assign re_terms[2*t] = scale(coef[N][0], 1'b0, single[I][0], triple[I][0]);
        assign re_terms[2*t+1] = scale(coef[N][1], 1'b0, single[I][1], triple[I][1]);
        assign im_terms[2*t] = scale(coef[N][0], 1'b0, single[I][1], triple[I][1]);
        assign im_terms[2*t+1] = scale(coef[N][1], 1'b1, single[I][0], triple[I][0]);
        assign re_carries[2*t] = coef[N][0][1];
        assign re_carries[2*t+1] = coef[N][1][1];
        assign im_carries[2*t] = coef[N][0][1];
        assign im_carries[2*t+1] = !coef[N][1][1];
      end

      always_ff @(posedge clk) begin
        leaf_re[e][k] <= leaf_sum(re_terms, re_carries);
        leaf_im[e][k] <= leaf_sum(im_terms, im_carries);
      end
    end
  end

  always_ff @(posedge clk) begin
    leaf_pidx <= window_pidx;
  end

  // Sum the leaves
  ck_timing_tree #(
      .NUM_IN(NUM_LEAVES),
      .IN_W  (LEAF_W),
      .OUT_W (CORR_W)
  ) u_tree_re_even (
      .clk     (clk),
      .in_terms(leaf_re[0]),
      .out_sum (out_re[0])
  );

  ck_timing_tree #(
      .NUM_IN(NUM_LEAVES),
      .IN_W  (LEAF_W),
      .OUT_W (CORR_W)
  ) u_tree_im_even (
      .clk     (clk),
      .in_terms(leaf_im[0]),
      .out_sum (out_im[0])
  );

  ck_timing_tree #(
      .NUM_IN(NUM_LEAVES),
      .IN_W  (LEAF_W),
      .OUT_W (CORR_W)
  ) u_tree_re_odd (
      .clk     (clk),
      .in_terms(leaf_re[1]),
      .out_sum (out_re[1])
  );

  ck_timing_tree #(
      .NUM_IN(NUM_LEAVES),
      .IN_W  (LEAF_W),
      .OUT_W (CORR_W)
  ) u_tree_im_odd (
      .clk     (clk),
      .in_terms(leaf_im[1]),
      .out_sum (out_im[1])
  );

  // Carry the pair index beside the tree
  always_ff @(posedge clk) begin
    tree_pidx[0] <= leaf_pidx;
    for (int unsigned d = 1; d < TREE_LATENCY; d++) begin
      tree_pidx[d] <= tree_pidx[d-1];
    end
  end

  // Valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quant_valid  <= 1'b0;
      window_valid <= 1'b0;
      leaf_valid   <= 1'b0;
      tree_valid   <= '0;
    end else begin
      quant_valid  <= in_valid;
      window_valid <= quant_valid;
      leaf_valid   <= window_valid;
      tree_valid   <= {tree_valid[TREE_LATENCY-2:0], leaf_valid};
    end
  end

  assign out_valid = tree_valid[TREE_LATENCY-1];
  assign out_pidx  = tree_pidx[TREE_LATENCY-1];

  // Assertions
`ifndef SYNTHESIS
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY out_valid)
  else $error("ck_timing_corr: valid lost in the pipeline");

  for (genvar e = 0; e < 2; e++) begin : g_range_check
    a_corr_range :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid && !$isunknown(
        {out_re[e], out_im[e]}
    ) |-> $signed(
        out_re[e]
    ) <= CORR_MAX && $signed(
        out_re[e]
    ) >= -CORR_MAX && $signed(
        out_im[e]
    ) <= CORR_MAX && $signed(
        out_im[e]
    ) >= -CORR_MAX)
    else $error("ck_timing_corr: correlation outside its range");
  end

`endif

endmodule
