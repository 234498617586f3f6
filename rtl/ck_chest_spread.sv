// Delay spread measure and smoothing set choice

module ck_chest_spread
  import ck_pkg::*;
#(
    parameter int unsigned NUM_ANT  = 1,
    parameter int unsigned SPREAD_W = 33
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               clear,
    input  logic signed [      SPREAD_W-1:0]                   near_re  [NUM_ANT][2],
    input  logic signed [      SPREAD_W-1:0]                   near_im  [NUM_ANT][2],
    input  logic signed [      SPREAD_W-1:0]                   far_re   [NUM_ANT][2],
    input  logic signed [      SPREAD_W-1:0]                   far_im   [NUM_ANT][2],
    input  logic                                               choose,
    input  logic        [SMOOTH_NUM_THR-1:0][SMOOTH_THR_W-1:0] threshold,
    output logic                                               set_valid,
    output logic        [  SMOOTH_SET_W-1:0]                   set
);

  // Sums
  localparam int unsigned NUM_SUMS = 4;
  localparam int unsigned NEAR_RE = 0;
  localparam int unsigned NEAR_IM = 1;
  localparam int unsigned FAR_RE = 2;
  localparam int unsigned FAR_IM = 3;
  localparam int unsigned NUM_TERMS = 2 * NUM_ANT;
  localparam int unsigned ACC_W = 48;
  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned NUM_CHUNKS = ACC_W / CHUNK_W;
  localparam int unsigned CHUNK_SUM_W = CHUNK_W + $clog2(NUM_TERMS + 2);

  // Normalization
  localparam int unsigned SHIFT_W = $clog2(ACC_W);
  localparam int unsigned WIDE_W = 2 * ACC_W - 1;
  localparam int unsigned NORM_DROP = 31;
  localparam int unsigned NORM_W = 18;
  localparam int unsigned SQUARE_W = 2 * NORM_W;
  localparam int unsigned MAG_W = SQUARE_W + 1;
  localparam int unsigned FRACTION_W = SMOOTH_THR_W + 1;
  localparam int unsigned FRACTION_SQ_W = 2 * FRACTION_W;
  localparam int unsigned TOP_DROP = 16;
  localparam int unsigned TOP_W = SQUARE_W - TOP_DROP;
  localparam int unsigned LIMIT_W = (TOP_W + 1) + (2 * SMOOTH_THR_W - TOP_DROP + 1);
  localparam int unsigned DOT_LATENCY = 3;

  // Choice pipeline stages, counted from the choose request
  localparam int unsigned STAGE_SHIFT = 1;
  localparam int unsigned STAGE_NORM = STAGE_SHIFT + 2;
  localparam int unsigned STAGE_SQUARE = STAGE_NORM + DOT_LATENCY;
  localparam int unsigned STAGE_LIMIT = STAGE_SQUARE + DOT_LATENCY;
  localparam int unsigned STAGE_SET = STAGE_LIMIT + 1;

  localparam logic signed [NORM_W-1:0] NORM_MAX = {1'b0, {(NORM_W - 1) {1'b1}}};
  localparam logic signed [NORM_W-1:0] NORM_MIN = {1'b1, {(NORM_W - 1) {1'b0}}};

  logic [ACC_W-1:0] terms[NUM_SUMS][NUM_TERMS];
  logic signed [ACC_W-1:0] total[NUM_SUMS];

  logic [ACC_W-2:0] spread;
  logic [SHIFT_W-1:0] shift;
  logic [SHIFT_W-1:0] shift_q;
  logic signed [ACC_W-1:0] total_q[NUM_SUMS];
  logic signed [WIDE_W-1:0] wide_q[NUM_SUMS];
  logic signed [NORM_W-1:0] norm_q[NUM_SUMS];
  logic signed [MAG_W-1:0] near_mag;
  logic signed [MAG_W-1:0] far_mag;
  logic signed [MAG_W-1:0] far_mag_q[DOT_LATENCY];
  logic signed [TOP_W:0] near_top;
  logic signed [LIMIT_W-1:0] limit[SMOOTH_NUM_THR];
  logic [STAGE_SET:1] valid_q;

  // Gather every lane's term of each sum, widened to the accumulator
  always_comb begin
    for (int unsigned a = 0; a < NUM_ANT; a++) begin
      for (int unsigned e = 0; e < 2; e++) begin
        terms[NEAR_RE][2*a+e] = ACC_W'(near_re[a][e]);
        terms[NEAR_IM][2*a+e] = ACC_W'(near_im[a][e]);
        terms[FAR_RE][2*a+e]  = ACC_W'(far_re[a][e]);
        terms[FAR_IM][2*a+e]  = ACC_W'(far_im[a][e]);
      end
    end
  end

  // Accumulate over the pass in 16-bit chunks
  // Each chunk adds its slice of every term and keeps the carries above it,
  // which join the next chunk one cycle later, so no add is wider than 20
  // bits. The terms are zero once the pass ends, so two cycles later every
  // carry has settled and the chunks read as the sum.
  for (genvar i = 0; i < NUM_SUMS; i++) begin : g_acc
    logic [CHUNK_SUM_W-1:0] chunk_q[NUM_CHUNKS];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int unsigned c = 0; c < NUM_CHUNKS; c++) begin
          chunk_q[c] <= '0;
        end
      end else if (clear) begin
        for (int unsigned c = 0; c < NUM_CHUNKS; c++) begin
          chunk_q[c] <= '0;
        end
      end else begin
        for (int unsigned c = 0; c < NUM_CHUNKS; c++) begin
          logic [CHUNK_SUM_W-1:0] next;
          next = CHUNK_SUM_W'(chunk_q[c][CHUNK_W-1:0]);
          if (c > 0) begin
            next = next + CHUNK_SUM_W'(chunk_q[c-1][CHUNK_SUM_W-1:CHUNK_W]);
          end
          for (int unsigned t = 0; t < NUM_TERMS; t++) begin
            next = next + CHUNK_SUM_W'(terms[i][t][c*CHUNK_W+:CHUNK_W]);
          end
          chunk_q[c] <= next;
        end
      end
    end

    for (genvar c = 0; c < NUM_CHUNKS; c++) begin : g_chunk
      assign total[i][c*CHUNK_W+:CHUNK_W] = chunk_q[c][CHUNK_W-1:0];
    end
  end

  // Find the shift that fills both parts of the lag-1 sum
  assign spread = (total[NEAR_RE][ACC_W-2:0] ^ {(ACC_W - 1) {total[NEAR_RE][ACC_W-1]}})
      | (total[NEAR_IM][ACC_W-2:0] ^ {(ACC_W - 1) {total[NEAR_IM][ACC_W-1]}});

  always_comb begin
    shift = SHIFT_W'(ACC_W - 1);
    for (int unsigned i = 0; i < ACC_W - 1; i++) begin
      if (spread[i]) begin
        shift = SHIFT_W'(ACC_W - 2 - i);
      end
    end
  end

  always_ff @(posedge clk) begin
    shift_q <= shift;
    total_q <= total;
  end

  // Normalize all four parts by that shift
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < NUM_SUMS; i++) begin
      wide_q[i] <= WIDE_W'(total_q[i]) <<< shift_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < NUM_SUMS; i++) begin
      norm_q[i] <= clip_norm(wide_q[i] >>> NORM_DROP);
    end
  end

  // Square both normalized sums
  ck_chest_dot #(
      .NUM_TERMS(2),
      .A_W      (NORM_W),
      .B_W      (NORM_W),
      .SUM_W    (MAG_W)
  ) u_near_mag (
      .clk(clk),
      .a  ('{norm_q[NEAR_RE], norm_q[NEAR_IM]}),
      .b  ('{norm_q[NEAR_RE], norm_q[NEAR_IM]}),
      .sum(near_mag)
  );

  ck_chest_dot #(
      .NUM_TERMS(2),
      .A_W      (NORM_W),
      .B_W      (NORM_W),
      .SUM_W    (MAG_W)
  ) u_far_mag (
      .clk(clk),
      .a  ('{norm_q[FAR_RE], norm_q[FAR_IM]}),
      .b  ('{norm_q[FAR_RE], norm_q[FAR_IM]}),
      .sum(far_mag)
  );

  // Scale the lag-1 magnitude by each squared threshold
  // The thresholds hold still for the whole packet, so their squares are
  // ready long before the magnitudes.
  assign near_top = $signed({1'b0, near_mag[TOP_DROP+:TOP_W]});

  for (genvar i = 0; i < SMOOTH_NUM_THR; i++) begin : g_threshold
    logic signed [FRACTION_W-1:0] fraction;
    logic signed [FRACTION_SQ_W-1:0] fraction_sq;
    logic signed [2*SMOOTH_THR_W-TOP_DROP:0] fraction_top;

    assign fraction = $signed({1'b0, threshold[i]});

    ck_chest_dot #(
        .NUM_TERMS(1),
        .A_W      (FRACTION_W),
        .B_W      (FRACTION_W),
        .SUM_W    (FRACTION_SQ_W)
    ) u_fraction_sq (
        .clk(clk),
        .a  ('{fraction}),
        .b  ('{fraction}),
        .sum(fraction_sq)
    );

    assign fraction_top = $signed({1'b0, fraction_sq[TOP_DROP+:2*SMOOTH_THR_W-TOP_DROP]});

    ck_chest_dot #(
        .NUM_TERMS(1),
        .A_W      (TOP_W + 1),
        .B_W      (2 * SMOOTH_THR_W - TOP_DROP + 1),
        .SUM_W    (LIMIT_W)
    ) u_limit (
        .clk(clk),
        .a  ('{near_top}),
        .b  ('{fraction_top}),
        .sum(limit[i])
    );
  end

  // Hold the lag-2 magnitude until the limits are ready
  always_ff @(posedge clk) begin
    far_mag_q[0] <= far_mag;
    for (int unsigned d = 1; d < DOT_LATENCY; d++) begin
      far_mag_q[d] <= far_mag_q[d-1];
    end
  end

  // Count the thresholds that the coherence falls below
  always_ff @(posedge clk) begin
    logic [SMOOTH_SET_W-1:0] below;
    below = '0;
    for (int unsigned i = 0; i < SMOOTH_NUM_THR; i++) begin
      if (LIMIT_W'(far_mag_q[DOT_LATENCY-1]) < limit[i]) begin
        below = below + SMOOTH_SET_W'(1);
      end
    end
    set <= below;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGE_SET-1:1], choose};
    end
  end

  assign set_valid = valid_q[STAGE_SET];

  // Clip a normalized sum to its width
  function automatic logic signed [NORM_W-1:0] clip_norm(input logic signed [WIDE_W-1:0] value);
    logic [WIDE_W-NORM_W:0] top;
    top = value[WIDE_W-1:NORM_W-1];
    if (top == '0 || top == '1) begin
      return $signed(value[NORM_W-1:0]);
    end
    return value[WIDE_W-1] ? NORM_MIN : NORM_MAX;
  endfunction

  function automatic logic fits_norm(input logic signed [WIDE_W-1:0] value);
    return clip_norm(value) == NORM_W'(value);
  endfunction

  // Parameter checks
  if (SMOOTH_NUM_THR >= (1 << SMOOTH_SET_W)) begin : g_set_check
    $error("ck_chest_spread: the set index cannot count every threshold");
  end

  if (LIMIT_W < MAG_W) begin : g_limit_check
    $error("ck_chest_spread: the limit is narrower than the magnitude");
  end

  // The lag-1 sum always fits its normalized width
  assert property (@(posedge clk) disable iff (!rst_n) valid_q[STAGE_NORM-1] |-> fits_norm(
      wide_q[NEAR_RE] >>> NORM_DROP
  ) && fits_norm(
      wide_q[NEAR_IM] >>> NORM_DROP
  ))
  else $error("ck_chest_spread: lag-1 sum clipped");

  // One choice at a time
  assert property (@(posedge clk) disable iff (!rst_n) choose |-> valid_q == '0)
  else $error("ck_chest_spread: choice requested while busy");

endmodule
