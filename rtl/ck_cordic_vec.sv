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
  localparam int unsigned XY_LOW_W = XY_W / 2;
  localparam int unsigned Z_LOW_W = Z_W / 2;

  // Add or subtract with a carry-select upper half
  // Synthesis maps plain adders to ripple chains, which do not fit a stage
  // behind the fanout of the sign, so the upper half is added for both carries.
  function automatic logic signed [XY_W-1:0] add_xy(
      input logic signed [XY_W-1:0] a, input logic signed [XY_W-1:0] b, input logic subtract);
    logic [XY_W-1:0] operand;
    logic [XY_LOW_W:0] low;
    logic [XY_W-XY_LOW_W-1:0] high_carry;
    logic [XY_W-XY_LOW_W-1:0] high_plain;
    operand = subtract ? ~$unsigned(b) : $unsigned(b);
    low = {1'b0, a[XY_LOW_W-1:0]} + {1'b0, operand[XY_LOW_W-1:0]} + (XY_LOW_W + 1)'(subtract);
    high_plain = a[XY_W-1:XY_LOW_W] + operand[XY_W-1:XY_LOW_W];
    high_carry = a[XY_W-1:XY_LOW_W] + operand[XY_W-1:XY_LOW_W] + 1'b1;
    return $signed({low[XY_LOW_W] ? high_carry : high_plain, low[XY_LOW_W-1:0]});
  endfunction

  function automatic logic [Z_W-1:0] add_z(input logic [Z_W-1:0] a, input logic [Z_W-1:0] b,
                                           input logic subtract);
    logic [Z_W-1:0] operand;
    logic [Z_LOW_W:0] low;
    logic [Z_W-Z_LOW_W-1:0] high_carry;
    logic [Z_W-Z_LOW_W-1:0] high_plain;
    operand = subtract ? ~b : b;
    low = {1'b0, a[Z_LOW_W-1:0]} + {1'b0, operand[Z_LOW_W-1:0]} + (Z_LOW_W + 1)'(subtract);
    high_plain = a[Z_W-1:Z_LOW_W] + operand[Z_W-1:Z_LOW_W];
    high_carry = a[Z_W-1:Z_LOW_W] + operand[Z_W-1:Z_LOW_W] + 1'b1;
    return {low[Z_LOW_W] ? high_carry : high_plain, low[Z_LOW_W-1:0]};
  endfunction

  logic signed [XY_W-1:0] x[ITER+1];
  logic signed [XY_W-1:0] y[ITER+1];
  logic [Z_W-1:0] z[ITER+1];
  logic y_negative[ITER+1];
  logic y_positive[ITER+1];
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

  // Keep the sign of y in both polarities
  // The x update reads one register and the y and z updates the other, which
  // halves the fanout of the sign ahead of the carry chains. Equal registers
  // would be merged by synthesis, complementary ones are kept.
  always_ff @(posedge clk) begin
    x[0] <= x_start;
    y[0] <= y_start;
    z[0] <= z_start;
    y_negative[0] <= y_start[XY_W-1];
    y_positive[0] <= !y_start[XY_W-1];
  end

  // Rotate toward the x axis, one iteration per stage
  for (genvar i = 0; i < ITER; i++) begin : g_iter
    logic signed [XY_W-1:0] x_next;
    logic signed [XY_W-1:0] y_next;
    logic [Z_W-1:0] z_next;

    assign x_next = add_xy(x[i], y[i] >>> i, y_negative[i]);
    assign y_next = add_xy(y[i], x[i] >>> i, y_positive[i]);
    assign z_next = add_z(z[i], ATAN_TABLE[i], !y_positive[i]);

    always_ff @(posedge clk) begin
      x[i+1] <= x_next;
      y[i+1] <= y_next;
      z[i+1] <= z_next;
      y_negative[i+1] <= y_next[XY_W-1];
      y_positive[i+1] <= !y_next[XY_W-1];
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
