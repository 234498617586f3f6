// Pilot tracking filter

module ck_pilot_track_filter
  import ck_pkg::*;
  import ck_arith_pkg::*;
#(
    localparam int unsigned SUM_K_W = 13,
    localparam int unsigned INV_W = 18,
    localparam int unsigned INV_SHIFT_W = 5,
    localparam int unsigned STATE_W = 32,
    localparam int unsigned DELTA_W = 22,
    localparam int unsigned GAIN_W = 4,
    localparam int unsigned SE_W = 18,
    localparam int unsigned SKE_W = 31
) (
    input  logic                          clk,
    input  logic        [    STATE_W-1:0] phase,
    input  logic signed [    STATE_W-1:0] freq,
    input  logic signed [    STATE_W-1:0] slope,
    input  logic signed [    STATE_W-1:0] rate,
    input  logic                          corr_arrives,
    input  logic                          slip_arrives,
    input  logic signed [    STATE_W-1:0] corr_off,
    input  logic signed [    STATE_W-1:0] corr_fc,
    input  logic signed [    STATE_W-1:0] slip_step,
    input  logic signed [       SE_W-1:0] sum_error,
    input  logic signed [      SKE_W-1:0] sum_weighted,
    input  logic        [      INV_W-1:0] inv,
    input  logic        [INV_SHIFT_W-1:0] inv_shift,
    input  logic signed [    SUM_K_W-1:0] sum_k,
    input  logic        [     GAIN_W-1:0] phase_gain,
    input  logic        [     GAIN_W-1:0] freq_gain,
    input  logic        [     GAIN_W-1:0] slope_gain,
    input  logic        [     GAIN_W-1:0] rate_gain,
    input  logic                          cp_long,
    input  logic                          flight_init,
    input  logic signed [    DELTA_W-1:0] chest_delta,
    output logic        [    ANGLE_W-1:0] phase_quant,
    output logic signed [    SLOPE_W-1:0] slope_quant,
    output logic        [    STATE_W-1:0] phase_new,
    output logic signed [    STATE_W-1:0] freq_new,
    output logic signed [    STATE_W-1:0] slope_next,
    output logic signed [    STATE_W-1:0] rate_next,
    output logic signed [    SLOPE_W-1:0] slope_out,
    output logic signed [    DELTA_W-1:0] delta,
    output logic signed [    STATE_W-1:0] flight_fc,
    output logic signed [    STATE_W-1:0] flight_off
);

  localparam int unsigned FREQ_W = 24;
  localparam int unsigned K_W = 16;
  localparam int unsigned P7_W = SKE_W - 7;
  localparam int unsigned FIT_PROD_W = P7_W + INV_W + 1;
  localparam int unsigned FIT_T_W = 18;
  localparam int unsigned PHASE_PROD_W = SLOPE_W + SUM_K_W;
  localparam int unsigned DIFF_W = 30;
  localparam int unsigned DELTA_PROD_W = FREQ_W + K_W;

  // Fixed-point limits
  localparam logic signed [STATE_W-1:0] SLOPE_LIMIT = 1 << 30;
  localparam logic signed [STATE_W-1:0] RATE_LIMIT = 1 << 28;
  localparam logic signed [STATE_W-1:0] FREQ_HIGH = (1 << (FREQ_W - 1)) - 1;
  localparam logic signed [STATE_W-1:0] FREQ_LOW = -(1 << (FREQ_W - 1));
  localparam logic [K_W-1:0] K_CP_SHORT = K_W'(29127);
  localparam logic [K_W-1:0] K_CP_LONG = K_W'(26214);

  // Saturate a state word to plus or minus a limit
  function automatic logic signed [STATE_W-1:0] clamp(input logic signed [STATE_W-1:0] value,
                                                      input logic signed [STATE_W-1:0] limit);
    if (value > limit) begin
      return limit;
    end else if (value < -limit) begin
      return -limit;
    end
    return value;
  endfunction

  // Round a slope state to the output slope and saturate it
  function automatic logic signed [SLOPE_W-1:0] quantize_slope(
      input logic signed [STATE_W-1:0] value);
    logic signed [SLOPE_W+3:0] rounded;
    rounded = (SLOPE_W + 4)'(value >>> 14) + $signed((SLOPE_W + 4)'({1'b0, value[13]}));
    if (rounded > $signed((SLOPE_W + 4)'((1 << (SLOPE_W - 1)) - 1))) begin
      return $signed(SLOPE_W'((1 << (SLOPE_W - 1)) - 1));
    end else if (rounded < -$signed((SLOPE_W + 4)'(1 << (SLOPE_W - 1)))) begin
      return $signed(SLOPE_W'(1 << (SLOPE_W - 1)));
    end
    return $signed(rounded[SLOPE_W-1:0]);
  endfunction

  // Add two state words, with a carry in for a difference
  function automatic logic [STATE_W-1:0] state_add(
      input logic [STATE_W-1:0] a, input logic [STATE_W-1:0] b, input logic carry_in);
    return STATE_W'(fast_add(ADD_MAX_W'(a), ADD_MAX_W'(b), carry_in));
  endfunction

  // Prediction
  logic [STATE_W-1:0] phase_sum_q;
  logic signed [STATE_W-1:0] slope_sum_q;
  logic signed [STATE_W-1:0] off_sel_q;
  logic signed [STATE_W-1:0] fc_sel_q;
  logic signed [STATE_W-1:0] step_sel_q;
  logic [STATE_W-1:0] phase_pred_q;
  logic signed [STATE_W-1:0] freq_pred_q;
  logic signed [STATE_W-1:0] slope_step_q;
  logic signed [STATE_W-1:0] slope_pred_q;

  // Fit
  logic signed [P7_W-1:0] p7;
  logic signed [INV_W:0] inv_signed;
  logic signed [FIT_PROD_W-1:0] fit_prod;
  logic signed [FIT_PROD_W-1:0] fit_t_q;
  logic signed [FIT_T_W-1:0] fit_t18_q;
  logic signed [FIT_T_W-1:0] fit_round;
  logic signed [SLOPE_W-1:0] d_slope_q;
  logic signed [PHASE_PROD_W-1:0] phase_prod;
  logic signed [DIFF_W-1:0] diff_q;
  logic signed [DIFF_W-12:0] diff_round;
  logic signed [SLOPE_W-1:0] d_phase_q;

  // Update
  logic signed [STATE_W-1:0] inc_phase_q;
  logic signed [STATE_W-1:0] inc_freq_q;
  logic signed [STATE_W-1:0] inc_slope_q;
  logic signed [STATE_W-1:0] inc_rate_q;
  logic signed [STATE_W-1:0] slope_new_q;
  logic signed [STATE_W-1:0] rate_new_q;
  logic signed [FREQ_W-1:0] freq_short_q;
  logic signed [DELTA_PROD_W-1:0] delta_prod;
  logic signed [DELTA_PROD_W-16:0] delta_round;
  logic signed [DELTA_W-1:0] flight_in_q;
  logic signed [STATE_W-1:0] flight_high_q;
  logic signed [STATE_W-1:0] flight_low_q;
  logic signed [STATE_W-1:0] flight_off_q;
  logic signed [STATE_W-1:0] flight_fc_q;
  logic signed [STATE_W-1:0] flight_off_q2;
  logic unused_bits;

  // Predict the phase and slope of the symbol
  // The selects are registered ahead of the adds so that no mux shares a
  // stage with a 32-bit add.
  always_ff @(posedge clk) begin
    phase_sum_q <= state_add(phase, freq, 1'b0);
    slope_sum_q <= state_add(slope, rate, 1'b0);
    off_sel_q   <= '0;
    fc_sel_q    <= '0;
    step_sel_q  <= '0;
    if (corr_arrives) begin
      off_sel_q <= corr_off;
      fc_sel_q  <= corr_fc;
    end
    if (slip_arrives) begin
      step_sel_q <= slip_step;
    end
  end

  always_ff @(posedge clk) begin
    phase_pred_q <= state_add(phase_sum_q, ~off_sel_q, 1'b1);
    freq_pred_q  <= state_add(freq, ~fc_sel_q, 1'b1);
    slope_step_q <= state_add(slope_sum_q, step_sel_q, 1'b0);
  end

  always_ff @(posedge clk) begin
    slope_pred_q <= clamp(slope_step_q, SLOPE_LIMIT);
    phase_quant  <= phase_pred_q[STATE_W-1:STATE_W-ANGLE_W] + ANGLE_W'(phase_pred_q[STATE_W-ANGLE_W-1]);
    slope_quant <= quantize_slope(slope_pred_q);
  end

  // Fit the slope
  assign p7 = P7_W'(sum_weighted >>> 7);
  assign inv_signed = $signed({1'b0, inv});

  ck_mul #(
      .A_W(P7_W),
      .B_W(INV_W + 1)
  ) u_fit_slope (
      .clk(clk),
      .a  (p7),
      .b  (inv_signed),
      .p  (fit_prod)
  );

  assign fit_round = (fit_t18_q + FIT_T_W'(1)) >>> 1;

  always_ff @(posedge clk) begin
    fit_t_q <= fit_prod >>> (inv_shift - INV_SHIFT_W'(1'b1));
    if (fit_t_q > FIT_PROD_W'((1 << (FIT_T_W - 1)) - 1)) begin
      fit_t18_q <= FIT_T_W'((1 << (FIT_T_W - 1)) - 1);
    end else if (fit_t_q < -FIT_PROD_W'(1 << (FIT_T_W - 1))) begin
      fit_t18_q <= FIT_T_W'(1 << (FIT_T_W - 1));
    end else begin
      fit_t18_q <= $signed(fit_t_q[FIT_T_W-1:0]);
    end
    if (fit_round > FIT_T_W'((1 << (SLOPE_W - 1)) - 1)) begin
      d_slope_q <= SLOPE_W'((1 << (SLOPE_W - 1)) - 1);
    end else if (fit_round < -FIT_T_W'(1 << (SLOPE_W - 1))) begin
      d_slope_q <= SLOPE_W'(1 << (SLOPE_W - 1));
    end else begin
      d_slope_q <= $signed(fit_round[SLOPE_W-1:0]);
    end
  end

  // Fit the phase at bin 0
  ck_mul #(
      .A_W(SLOPE_W),
      .B_W(SUM_K_W)
  ) u_fit_phase (
      .clk(clk),
      .a  (d_slope_q),
      .b  (sum_k),
      .p  (phase_prod)
  );

  assign diff_round = (DIFF_W - 11)'(diff_q >>> 12) + $signed((DIFF_W - 11)'({1'b0, diff_q[11]}));

  always_ff @(posedge clk) begin
    diff_q <= (DIFF_W'(sum_error) <<< 8) - DIFF_W'(phase_prod);
    if (diff_round > (DIFF_W - 11)'((1 << (SLOPE_W - 1)) - 1)) begin
      d_phase_q <= SLOPE_W'((1 << (SLOPE_W - 1)) - 1);
    end else if (diff_round < -(DIFF_W - 11)'(1 << (SLOPE_W - 1))) begin
      d_phase_q <= SLOPE_W'(1 << (SLOPE_W - 1));
    end else begin
      d_phase_q <= $signed(diff_round[SLOPE_W-1:0]);
    end
  end

  // Scale the innovations by the gains
  always_ff @(posedge clk) begin
    inc_phase_q <= (STATE_W'(d_phase_q) <<< 16) >>> phase_gain;
    inc_freq_q  <= (STATE_W'(d_phase_q) <<< 16) >>> freq_gain;
    inc_slope_q <= (STATE_W'(d_slope_q) <<< 14) >>> slope_gain;
    inc_rate_q  <= (STATE_W'(d_slope_q) <<< 14) >>> rate_gain;
  end

  always_ff @(posedge clk) begin
    phase_new   <= state_add(phase_pred_q, inc_phase_q, 1'b0);
    freq_new    <= state_add(freq_pred_q, inc_freq_q, 1'b0);
    slope_new_q <= state_add(slope_pred_q, inc_slope_q, 1'b0);
    rate_new_q  <= state_add(rate, inc_rate_q, 1'b0);
  end

  assign slope_next = clamp(slope_new_q, SLOPE_LIMIT);
  assign rate_next  = clamp(rate_new_q, RATE_LIMIT);
  assign slope_out  = quantize_slope(slope);

  // Convert the frequency into a phase increment
  always_ff @(posedge clk) begin
    if ((freq >>> 8) > FREQ_HIGH) begin
      freq_short_q <= FREQ_W'((1 << (FREQ_W - 1)) - 1);
    end else if ((freq >>> 8) < FREQ_LOW) begin
      freq_short_q <= FREQ_W'(1 << (FREQ_W - 1));
    end else begin
      freq_short_q <= FREQ_W'(freq >>> 8);
    end
  end

  ck_mul #(
      .A_W(FREQ_W),
      .B_W(K_W)
  ) u_delta (
      .clk(clk),
      .a  (freq_short_q),
      .b  ($signed(cp_long ? K_CP_LONG : K_CP_SHORT)),
      .p  (delta_prod)
  );

  assign delta_round = (DELTA_PROD_W - 15)'(delta_prod >>> 16) + $signed(
      (DELTA_PROD_W - 15)'({1'b0, delta_prod[15]})
  );

  always_ff @(posedge clk) begin
    if (delta_round > (DELTA_PROD_W - 15)'((1 << (DELTA_W - 1)) - 1)) begin
      delta <= DELTA_W'((1 << (DELTA_W - 1)) - 1);
    end else if (delta_round < -(DELTA_PROD_W - 15)'(1 << (DELTA_W - 1))) begin
      delta <= DELTA_W'(1 << (DELTA_W - 1));
    end else begin
      delta <= $signed(delta_round[DELTA_W-1:0]);
    end
  end

  // Turn a delta into its effect on the symbol phases
  // FC is delta times the symbol period and OFF is delta times 511 / 2.
  always_ff @(posedge clk) begin
    flight_in_q   <= flight_init ? chest_delta : delta;
    flight_high_q <= STATE_W'(flight_in_q) <<< 9;
    flight_low_q  <= STATE_W'(flight_in_q) <<< (cp_long ? 7 : 6);
    flight_off_q  <= state_add(STATE_W'(flight_in_q) <<< 9, ~STATE_W'(flight_in_q), 1'b1);
  end

  always_ff @(posedge clk) begin
    flight_fc_q   <= state_add(flight_high_q, flight_low_q, 1'b0);
    flight_off_q2 <= flight_off_q;
  end

  assign flight_fc = flight_fc_q;
  assign flight_off = flight_off_q2 >>> 1;

  // Bits below the kept part of each product
  assign unused_bits = ^{sum_weighted[6:0], delta_prod[DELTA_PROD_W-1], fit_prod, flight_off_q2[0]};

endmodule
