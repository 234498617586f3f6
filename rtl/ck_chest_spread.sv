// Delay spread measure and smoothing set choice

module ck_chest_spread
  import ck_pkg::*;
#(
    parameter int unsigned NUM_ANT = 1,
    parameter int unsigned SPREAD_W = 21
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           clear,
    input  logic signed [    SPREAD_W-1:0]                 lag_re   [NUM_ANT][2],
    input  logic signed [    SPREAD_W-1:0]                 lag_im   [NUM_ANT][2],
    input  logic signed [    SPREAD_W-1:0]                 power    [NUM_ANT][2],
    input  logic                                           choose,
    input  logic        [SMOOTH_NUM_THR-1:0][SMOOTH_THR_W-1:0] threshold,
    output logic                                           set_valid,
    output logic        [  SMOOTH_SET_W-1:0]               set
);

  // Sums
  localparam int unsigned NUM_SUMS = 3;
  localparam int unsigned SUM_C_RE = 0;
  localparam int unsigned SUM_C_IM = 1;
  localparam int unsigned SUM_P = 2;
  localparam int unsigned LANE_SUM_W = SPREAD_W + 1;
  localparam int unsigned ANT_SUM_W = LANE_SUM_W + $clog2(NUM_ANT + 1);
  localparam int unsigned ACC_W = 32;
  localparam int unsigned HALF_ACC_W = ACC_W / 2;

  // Normalization
  localparam int unsigned SHIFT_W = $clog2(ACC_W);
  localparam int unsigned WIDE_W = 2 * ACC_W - 1;
  localparam int unsigned NORM_DROP = 15;
  localparam int unsigned POWER_NORM_W = 16;
  localparam int unsigned CORR_NORM_W = 18;
  localparam int unsigned MAG_W = 2 * CORR_NORM_W + 1;
  localparam int unsigned SCALED_W = 2 * (SMOOTH_THR_W + 1);
  localparam int unsigned LIMIT_W = 2 * (POWER_NORM_W + 1);
  localparam int unsigned DOT_LATENCY = 3;

  // Choice pipeline stages, counted from the choose request
  localparam int unsigned STAGE_SHIFT = 1;
  localparam int unsigned STAGE_NORM = STAGE_SHIFT + 2;
  localparam int unsigned STAGE_SCALED = STAGE_NORM + DOT_LATENCY;
  localparam int unsigned STAGE_LIMIT = STAGE_SCALED + DOT_LATENCY;
  localparam int unsigned STAGE_SET = STAGE_LIMIT + 1;

  localparam logic signed [CORR_NORM_W-1:0] CORR_MAX = {1'b0, {(CORR_NORM_W - 1) {1'b1}}};
  localparam logic signed [CORR_NORM_W-1:0] CORR_MIN = {1'b1, {(CORR_NORM_W - 1) {1'b0}}};

  logic signed [LANE_SUM_W-1:0] lane_sum_q[NUM_SUMS][NUM_ANT];
  logic signed [ANT_SUM_W-1:0] ant_sum_q[NUM_SUMS];
  logic [HALF_ACC_W:0] acc_low[NUM_SUMS];
  logic [HALF_ACC_W-1:0] acc_high[NUM_SUMS];
  logic signed [ACC_W-1:0] total[NUM_SUMS];

  logic [SHIFT_W-1:0] shift;
  logic [SHIFT_W-1:0] shift_q;
  logic signed [ACC_W-1:0] total_q[NUM_SUMS];
  logic signed [WIDE_W-1:0] wide_q[NUM_SUMS];
  logic signed [CORR_NORM_W-1:0] corr_norm_q[2];
  logic signed [POWER_NORM_W:0] power_norm_q;
  logic signed [MAG_W-1:0] magnitude;
  logic signed [MAG_W-1:0] magnitude_q[DOT_LATENCY];
  logic signed [SCALED_W-1:0] scaled[SMOOTH_NUM_THR];
  logic signed [POWER_NORM_W:0] limit_in[SMOOTH_NUM_THR];
  logic signed [LIMIT_W-1:0] limit[SMOOTH_NUM_THR];
  logic [STAGE_SET:1] valid_q;

  // Add both lanes of every antenna
  always_ff @(posedge clk) begin
    for (int unsigned a = 0; a < NUM_ANT; a++) begin
      lane_sum_q[SUM_C_RE][a] <= LANE_SUM_W'(lag_re[a][0]) + LANE_SUM_W'(lag_re[a][1]);
      lane_sum_q[SUM_C_IM][a] <= LANE_SUM_W'(lag_im[a][0]) + LANE_SUM_W'(lag_im[a][1]);
      lane_sum_q[SUM_P][a] <= LANE_SUM_W'(power[a][0]) + LANE_SUM_W'(power[a][1]);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < NUM_SUMS; i++) begin
      logic signed [ANT_SUM_W-1:0] across;
      across = '0;
      for (int unsigned a = 0; a < NUM_ANT; a++) begin
        across = across + ANT_SUM_W'(lane_sum_q[i][a]);
      end
      ant_sum_q[i] <= across;
    end
  end

  // Accumulate over the pass in two halves
  // As for the slope sum, the low half's carry joins the high half one cycle
  // later, so no add is wider than 17 bits.
  for (genvar i = 0; i < NUM_SUMS; i++) begin : g_acc
    logic signed [ACC_W-1:0] addend;
    assign addend = ACC_W'(ant_sum_q[i]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        acc_low[i]  <= '0;
        acc_high[i] <= '0;
      end else if (clear) begin
        acc_low[i]  <= '0;
        acc_high[i] <= '0;
      end else begin
        acc_low[i] <= (HALF_ACC_W + 1)'(acc_low[i][HALF_ACC_W-1:0])
            + (HALF_ACC_W + 1)'(addend[HALF_ACC_W-1:0]);
        acc_high[i] <= acc_high[i] + addend[ACC_W-1:HALF_ACC_W]
            + HALF_ACC_W'(acc_low[i][HALF_ACC_W]);
      end
    end

    always_ff @(posedge clk) begin
      total[i] <= $signed(
          {acc_high[i] + HALF_ACC_W'(acc_low[i][HALF_ACC_W]), acc_low[i][HALF_ACC_W-1:0]}
      );
    end
  end

  // Find the shift that brings the power's top bit to bit 30
  always_comb begin
    shift = SHIFT_W'(ACC_W - 1);
    for (int unsigned i = 0; i < ACC_W - 1; i++) begin
      if (total[SUM_P][i]) begin
        shift = SHIFT_W'(ACC_W - 2 - i);
      end
    end
  end

  always_ff @(posedge clk) begin
    shift_q <= shift;
    total_q <= total;
  end

  // Normalize the sums by the power's shift
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < NUM_SUMS; i++) begin
      wide_q[i] <= WIDE_W'(total_q[i]) <<< shift_q;
    end
  end

  always_ff @(posedge clk) begin
    corr_norm_q[0] <= clip_corr(wide_q[SUM_C_RE] >>> NORM_DROP);
    corr_norm_q[1] <= clip_corr(wide_q[SUM_C_IM] >>> NORM_DROP);
    power_norm_q   <= $signed({1'b0, wide_q[SUM_P][NORM_DROP+:POWER_NORM_W]});
  end

  // Square the correlation and scale the power by each threshold
  ck_chest_dot #(
      .NUM_TERMS(2),
      .A_W      (CORR_NORM_W),
      .B_W      (CORR_NORM_W),
      .SUM_W    (MAG_W)
  ) u_magnitude (
      .clk(clk),
      .a  ('{corr_norm_q[0], corr_norm_q[1]}),
      .b  ('{corr_norm_q[0], corr_norm_q[1]}),
      .sum(magnitude)
  );

  for (genvar i = 0; i < SMOOTH_NUM_THR; i++) begin : g_threshold
    logic signed [SMOOTH_THR_W:0] fraction;
    assign fraction = $signed({1'b0, threshold[i]});

    ck_chest_dot #(
        .NUM_TERMS(1),
        .A_W      (POWER_NORM_W + 1),
        .B_W      (SMOOTH_THR_W + 1),
        .SUM_W    (SCALED_W)
    ) u_scale (
        .clk(clk),
        .a  ('{power_norm_q}),
        .b  ('{fraction}),
        .sum(scaled[i])
    );

    // Square the scaled power
    assign limit_in[i] = $signed({1'b0, scaled[i][SMOOTH_THR_W+:POWER_NORM_W]});

    ck_chest_dot #(
        .NUM_TERMS(1),
        .A_W      (POWER_NORM_W + 1),
        .B_W      (POWER_NORM_W + 1),
        .SUM_W    (LIMIT_W)
    ) u_limit (
        .clk(clk),
        .a  ('{limit_in[i]}),
        .b  ('{limit_in[i]}),
        .sum(limit[i])
    );
  end

  // Hold the magnitude until the limits are squared
  always_ff @(posedge clk) begin
    magnitude_q[0] <= magnitude;
    for (int unsigned d = 1; d < DOT_LATENCY; d++) begin
      magnitude_q[d] <= magnitude_q[d-1];
    end
  end

  // Count the thresholds that the coherence falls below
  always_ff @(posedge clk) begin
    logic [SMOOTH_SET_W-1:0] below;
    below = '0;
    for (int unsigned i = 0; i < SMOOTH_NUM_THR; i++) begin
      if (magnitude_q[DOT_LATENCY-1] < MAG_W'(limit[i])) begin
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

  // Clip a normalized correlation to its width
  function automatic logic signed [CORR_NORM_W-1:0] clip_corr(
      input logic signed [WIDE_W-1:0] value);
    logic [WIDE_W-CORR_NORM_W:0] top;
    top = value[WIDE_W-1:CORR_NORM_W-1];
    if (top == '0 || top == '1) begin
      return $signed(value[CORR_NORM_W-1:0]);
    end
    return value[WIDE_W-1] ? CORR_MIN : CORR_MAX;
  endfunction

  // Parameter checks
  if (SMOOTH_NUM_THR >= (1 << SMOOTH_SET_W)) begin : g_set_check
    $error("ck_chest_spread: the set index cannot count every threshold");
  end

  // The power is a sum of squares
  assert property (@(posedge clk) disable iff (!rst_n) valid_q[STAGE_SHIFT] |-> total_q[SUM_P] >= 0)
  else $error("ck_chest_spread: negative power");

  // One choice at a time
  assert property (@(posedge clk) disable iff (!rst_n) choose |-> valid_q == '0)
  else $error("ck_chest_spread: choice requested while busy");

endmodule
