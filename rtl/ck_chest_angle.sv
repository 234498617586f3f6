// Angle of a long sum

module ck_chest_angle
  import ck_pkg::*;
#(
    parameter int unsigned SUM_W = 32,
    parameter int unsigned CORDIC_W = 18,
    parameter int unsigned CORDIC_ITER = 16
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start,
    input  logic signed [  SUM_W-1:0] sum_re,
    input  logic signed [  SUM_W-1:0] sum_im,
    output logic                      angle_valid,
    output logic signed [ANGLE_W-1:0] angle
);

  localparam int unsigned SHIFT_W = $clog2(SUM_W);
  localparam int unsigned LATENCY = 2 + CORDIC_ITER + CORDIC_EXTRA_LATENCY;

  logic [SUM_W-2:0] spread;
  logic [SHIFT_W-1:0] shift;
  logic signed [SUM_W-1:0] sum_re_q;
  logic signed [SUM_W-1:0] sum_im_q;
  logic [SHIFT_W-1:0] shift_q;
  logic signed [CORDIC_W-1:0] norm_re;
  logic signed [CORDIC_W-1:0] norm_im;
  logic signed [CORDIC_W-1:0] cordic_x_q;
  logic signed [CORDIC_W-1:0] cordic_y_q;
  logic signed [CORDIC_W+1:0] cordic_mag;
  logic [LATENCY-1:0] valid_q;

  // Count the sign bits both parts share
  assign spread = (sum_re[SUM_W-2:0] ^ {(SUM_W - 1) {sum_re[SUM_W-1]}})
      | (sum_im[SUM_W-2:0] ^ {(SUM_W - 1) {sum_im[SUM_W-1]}});

  always_comb begin
    shift = SHIFT_W'(SUM_W - 1);
    for (int unsigned i = 0; i < SUM_W - 1; i++) begin
      if (spread[i]) begin
        shift = SHIFT_W'(SUM_W - 2 - i);
      end
    end
  end

  always_ff @(posedge clk) begin
    sum_re_q <= sum_re;
    sum_im_q <= sum_im;
    shift_q  <= shift;
  end

  // Normalize and keep the top bits
  assign norm_re = CORDIC_W'((sum_re_q <<< shift_q) >>> (SUM_W - CORDIC_W));
  assign norm_im = CORDIC_W'((sum_im_q <<< shift_q) >>> (SUM_W - CORDIC_W));

  always_ff @(posedge clk) begin
    cordic_x_q <= norm_re;
    cordic_y_q <= norm_im;
  end

  // Measure the angle
  ck_cordic_vec #(
      .IN_W(CORDIC_W),
      .ITER(CORDIC_ITER)
  ) u_cordic (
      .clk      (clk),
      .in_x     (cordic_x_q),
      .in_y     (cordic_y_q),
      .out_angle(angle),
      .out_mag  (cordic_mag)
  );

  // Track the request through the pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], start};
    end
  end

  assign angle_valid = valid_q[LATENCY-1];

  // Normalized input keeps the magnitude in range
  assert property (@(posedge clk) disable iff (!rst_n) angle_valid |-> cordic_mag >= 0)
  else $error("ck_chest_angle: magnitude wrapped");

  // One request at a time
  assert property (@(posedge clk) disable iff (!rst_n) start |-> valid_q == '0)
  else $error("ck_chest_angle: request while busy");

endmodule
