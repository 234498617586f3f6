// Vectoring CORDIC

module ck_cordic_vec
  import ck_pkg::*;
#(
    parameter int unsigned IN_W = 16,
    parameter int unsigned ITER = 16
) (
    input  logic                      clk,
    input  logic signed [   IN_W-1:0] in_x,
    input  logic signed [   IN_W-1:0] in_y,
    output logic signed [ANGLE_W-1:0] out_angle,
    output logic signed [   IN_W+1:0] out_mag
);

  localparam int unsigned XY_GUARD = 4;
  localparam int unsigned ANGLE_GUARD = 6;
  localparam int unsigned XY_W = IN_W + 2 + XY_GUARD;
  localparam int unsigned Z_W = ANGLE_W + ANGLE_GUARD;
  localparam int unsigned MAX_ITER = 20;

  // Arctangent of 2^-i in turns, scaled by 2^Z_W and rounded to nearest
  localparam logic [MAX_ITER-1:0][Z_W-1:0] ATAN_TABLE = {
    Z_W'(1),
    Z_W'(3),
    Z_W'(5),
    Z_W'(10),
    Z_W'(20),
    Z_W'(41),
    Z_W'(81),
    Z_W'(163),
    Z_W'(326),
    Z_W'(652),
    Z_W'(1304),
    Z_W'(2608),
    Z_W'(5215),
    Z_W'(10430),
    Z_W'(20854),
    Z_W'(41667),
    Z_W'(83012),
    Z_W'(163534),
    Z_W'(309505),
    Z_W'(524288)
  };

  localparam logic [Z_W-1:0] QUARTER_TURN = Z_W'(1) << (Z_W - 2);

  typedef enum int unsigned {
    FOR_X = 0,
    FOR_Y = 1,
    FOR_Z = 2
  } sign_copy_e;

  logic signed [XY_W-1:0] x[ITER+1];
  logic signed [XY_W-1:0] y[ITER+1];
  logic [Z_W-1:0] z[ITER+1];
  logic [2:0] y_negative[ITER+1];
  logic signed [XY_W-1:0] in_x_wide;
  logic signed [XY_W-1:0] in_y_wide;
  logic signed [XY_W-1:0] x_start;
  logic signed [XY_W-1:0] y_start;
  logic [Z_W-1:0] z_start;

  assign in_x_wide = XY_W'(in_x) <<< XY_GUARD;
  assign in_y_wide = XY_W'(in_y) <<< XY_GUARD;

  // Pre-rotate into the right half plane
  always_comb begin
    if (!in_x[IN_W-1]) begin
      x_start = in_x_wide;
      y_start = in_y_wide;
      z_start = '0;
    end else if (!in_y[IN_W-1]) begin
      x_start = in_y_wide;
      y_start = -in_x_wide;
      z_start = QUARTER_TURN;
    end else begin
      x_start = -in_y_wide;
      y_start = in_x_wide;
      z_start = -QUARTER_TURN;
    end
  end

  // Keep one copy of the sign of y for each datapath
  // The copies split the fanout of the sign, which otherwise sets the stage
  // delay ahead of the carry chains.
  always_ff @(posedge clk) begin
    x[0] <= x_start;
    y[0] <= y_start;
    z[0] <= z_start;
    y_negative[0] <= {3{y_start[XY_W-1]}};
  end

  // Rotate toward the x axis, one iteration per stage
  for (genvar i = 0; i < ITER; i++) begin : g_iter
    logic signed [XY_W-1:0] x_next;
    logic signed [XY_W-1:0] y_next;
    logic [Z_W-1:0] z_next;

    assign x_next = y_negative[i][FOR_X] ? x[i] - (y[i] >>> i) : x[i] + (y[i] >>> i);
    assign y_next = y_negative[i][FOR_Y] ? y[i] + (x[i] >>> i) : y[i] - (x[i] >>> i);
    assign z_next = y_negative[i][FOR_Z] ? z[i] - ATAN_TABLE[i] : z[i] + ATAN_TABLE[i];

    always_ff @(posedge clk) begin
      x[i+1] <= x_next;
      y[i+1] <= y_next;
      z[i+1] <= z_next;
      y_negative[i+1] <= {3{y_next[XY_W-1]}};
    end
  end

  // Round angle and magnitude half up
  always_ff @(posedge clk) begin
    out_angle <= $signed(z[ITER][Z_W-1:ANGLE_GUARD] + ANGLE_W'(z[ITER][ANGLE_GUARD-1]));
    out_mag   <= $signed(x[ITER][XY_W-1:XY_GUARD] + (IN_W + 2)'(x[ITER][XY_GUARD-1]));
  end

  // Parameter checks
  if (ITER < 1 || ITER > MAX_ITER) begin : g_iter_check
    $error("ck_cordic_vec: ITER must lie in 1..20");
  end

endmodule
