// Sine and cosine of a phase

module ck_sincos
  import ck_pkg::*;
(
    input  logic                      clk,
    input  logic        [ANGLE_W-1:0] in_phase,
    output logic signed [ANGLE_W-1:0] out_cos,
    output logic signed [ANGLE_W-1:0] out_sin
);

  localparam int unsigned INDEX_W = 7;
  localparam int unsigned FRAC_W = 7;
  localparam int unsigned POINT_W = 15;
  localparam int unsigned DIFF_W = 9;
  localparam int unsigned PROD_W = DIFF_W + FRAC_W + 1;
  localparam int unsigned VALUE_W = ANGLE_W;

  localparam logic signed [PROD_W-1:0] ROUND_HALF = PROD_W'(1) <<< (FRAC_W - 1);

  typedef enum logic [1:0] {
    QUADRANT_0 = 2'd0,
    QUADRANT_1 = 2'd1,
    QUADRANT_2 = 2'd2,
    QUADRANT_3 = 2'd3
  } quadrant_e;

  logic [INDEX_W-1:0] index;
  logic [FRAC_W-1:0] frac;
  logic [POINT_W-1:0] sin_lo;
  logic [POINT_W-1:0] sin_hi;
  logic [POINT_W-1:0] cos_lo;
  logic [POINT_W-1:0] cos_hi;

  logic [POINT_W-1:0] sin_base_q;
  logic [POINT_W-1:0] cos_base_q;
  logic signed [DIFF_W-1:0] sin_diff_q;
  logic signed [DIFF_W-1:0] cos_diff_q;
  (* keep *) logic [FRAC_W-1:0] sin_frac_q;
  (* keep *) logic [FRAC_W-1:0] cos_frac_q;
  quadrant_e quadrant_q1;

  logic [POINT_W-1:0] sin_base_q2;
  logic [POINT_W-1:0] cos_base_q2;
  logic signed [PROD_W-1:0] sin_prod_q;
  logic signed [PROD_W-1:0] cos_prod_q;
  quadrant_e quadrant_q2;

  logic signed [VALUE_W-1:0] sin_step;
  logic signed [VALUE_W-1:0] cos_step;
  logic signed [VALUE_W-1:0] sin_value_q;
  logic signed [VALUE_W-1:0] cos_value_q;
  quadrant_e quadrant_q3;

  // Split the phase into quadrant, table index and fraction
  assign index = in_phase[ANGLE_W-3-:INDEX_W];
  assign frac  = in_phase[FRAC_W-1:0];

  // Look up the points on both sides of the phase
  // The cosine of the reduced phase reads the table mirrored, at the
  // inverted index, so no phase subtraction is needed.
  ck_sine_rom u_sin_rom (
      .addr(index),
      .lo  (sin_lo),
      .hi  (sin_hi)
  );

  ck_sine_rom u_cos_rom (
      .addr(~index),
      .lo  (cos_lo),
      .hi  (cos_hi)
  );

  always_ff @(posedge clk) begin
    sin_base_q  <= sin_lo;
    sin_diff_q  <= $signed(DIFF_W'(sin_hi - sin_lo));
    cos_base_q  <= cos_hi;
    cos_diff_q  <= $signed(DIFF_W'(cos_lo - cos_hi));
    sin_frac_q  <= frac;
    cos_frac_q  <= frac;
    quadrant_q1 <= quadrant_e'(in_phase[ANGLE_W-1-:2]);
  end

  // Scale the step by the fraction
  // Each product reads its own copy of the fraction, which halves the fanout
  // ahead of the partial products. The keep attributes stop synthesis from
  // merging the two equal registers.
  always_ff @(posedge clk) begin
    sin_base_q2 <= sin_base_q;
    cos_base_q2 <= cos_base_q;
    sin_prod_q  <= PROD_W'(sin_diff_q) * $signed(PROD_W'(sin_frac_q));
    cos_prod_q  <= PROD_W'(cos_diff_q) * $signed(PROD_W'(cos_frac_q));
    quadrant_q2 <= quadrant_q1;
  end

  // Round the step half up and add it to the base point
  assign sin_step = VALUE_W'((sin_prod_q + ROUND_HALF) >>> FRAC_W);
  assign cos_step = VALUE_W'((cos_prod_q + ROUND_HALF) >>> FRAC_W);

  always_ff @(posedge clk) begin
    sin_value_q <= $signed(VALUE_W'(sin_base_q2)) + sin_step;
    cos_value_q <= $signed(VALUE_W'(cos_base_q2)) + cos_step;
    quadrant_q3 <= quadrant_q2;
  end

  // Place the result in its quadrant
  always_ff @(posedge clk) begin
    case (quadrant_q3)
      QUADRANT_0: begin
        out_cos <= cos_value_q;
        out_sin <= sin_value_q;
      end
      QUADRANT_1: begin
        out_cos <= -sin_value_q;
        out_sin <= cos_value_q;
      end
      QUADRANT_2: begin
        out_cos <= -cos_value_q;
        out_sin <= -sin_value_q;
      end
      QUADRANT_3: begin
        out_cos <= sin_value_q;
        out_sin <= -cos_value_q;
      end
      default: begin
        out_cos <= cos_value_q;
        out_sin <= sin_value_q;
      end
    endcase
  end

endmodule
