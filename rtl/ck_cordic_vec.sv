// Vectoring CORDIC

module ck_cordic_vec
  import ck_pkg::*;
  import ck_arith_pkg::*;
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

  // Add or subtract through the shared prefix adder
  function automatic logic signed [XY_W-1:0] add_xy(
      input logic signed [XY_W-1:0] a, input logic signed [XY_W-1:0] b, input logic subtract);
    logic [ADD_MAX_W-1:0] operand;
    operand = ADD_MAX_W'(b);
    return $signed(XY_W'(fast_add(ADD_MAX_W'(a), subtract ? ~operand : operand, subtract)));
  endfunction

  function automatic logic [Z_W-1:0] add_z(input logic [Z_W-1:0] a, input logic [Z_W-1:0] b,
                                           input logic subtract);
    logic [ADD_MAX_W-1:0] operand;
    operand = ADD_MAX_W'(b);
    return Z_W'(fast_add(ADD_MAX_W'(a), subtract ? ~operand : operand, subtract));
  endfunction

  logic signed [XY_W-1:0] x[ITER+1];
  logic signed [XY_W-1:0] y[ITER+1];
  logic [Z_W-1:0] z[ITER+1];
  (* keep *) logic x_subtract[ITER+1];
  (* keep *) logic y_subtract[ITER+1];
  (* keep *) logic z_subtract[ITER+1];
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

  // Keep one copy of the sign of y for each update
  // Each copy drives one word of operand inversions, which keeps the sign's
  // fanout off the carry network. The copies carry keep attributes because
  // synthesis would otherwise merge the equal ones with the sign bit of y.
  always_ff @(posedge clk) begin
    x[0] <= x_start;
    y[0] <= y_start;
    z[0] <= z_start;
    x_subtract[0] <= y_start[XY_W-1];
    y_subtract[0] <= !y_start[XY_W-1];
    z_subtract[0] <= y_start[XY_W-1];
  end

  // Rotate toward the x axis, one iteration per stage
  for (genvar i = 0; i < ITER; i++) begin : g_iter
    logic signed [XY_W-1:0] x_next;
    logic signed [XY_W-1:0] y_next;
    logic [Z_W-1:0] z_next;

    assign x_next = add_xy(x[i], y[i] >>> i, x_subtract[i]);
    assign y_next = add_xy(y[i], x[i] >>> i, y_subtract[i]);
    assign z_next = add_z(z[i], ATAN_TABLE[i], z_subtract[i]);

    always_ff @(posedge clk) begin
      x[i+1] <= x_next;
      y[i+1] <= y_next;
      z[i+1] <= z_next;
      x_subtract[i+1] <= y_next[XY_W-1];
      y_subtract[i+1] <= !y_next[XY_W-1];
      z_subtract[i+1] <= y_next[XY_W-1];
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
