// Fine timing correlation power

module ck_timing_power
  import ck_pkg::*;
#(
    parameter int unsigned CORR_W  = 18,
    parameter int unsigned FR_W    = 12,
    parameter int unsigned POWER_W = 23
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_valid,
    input  logic [PIDX_W-1:0]              in_pidx,
    input  logic [       1:0][ CORR_W-1:0] in_re,
    input  logic [       1:0][ CORR_W-1:0] in_im,
    output logic                           out_valid,
    output logic [PIDX_W-1:0]              out_pidx,
    output logic [       1:0][   FR_W-1:0] out_fr_re,
    output logic [       1:0][   FR_W-1:0] out_fr_im,
    output logic [       1:0][POWER_W-1:0] out_power
);

  localparam int unsigned ROUND_SHIFT = CORR_W - FR_W;
  localparam int unsigned SQUARE_W = 2 * FR_W;
  localparam int unsigned LATENCY = 1 + MUL_LATENCY + 1;
  localparam logic signed [CORR_W-1:0] ROUND_HALF = CORR_W'(1 << (ROUND_SHIFT - 1));

  logic        [          1:0][CORR_W-1:0]           rounded_re;
  logic        [          1:0][CORR_W-1:0]           rounded_im;
  logic        [          1:0][  FR_W-1:0]           fr_re;
  logic        [          1:0][  FR_W-1:0]           fr_im;
  logic signed [ SQUARE_W-1:0]                       square_re  [2];
  logic signed [ SQUARE_W-1:0]                       square_im  [2];
  logic        [  LATENCY-1:0]                       valid_pipe;
  logic        [  LATENCY-1:0][PIDX_W-1:0]           pidx_pipe;
  logic        [MUL_LATENCY:0][       1:0][FR_W-1:0] fr_re_pipe;
  logic        [MUL_LATENCY:0][       1:0][FR_W-1:0] fr_im_pipe;


  // Round both positions to FR_W bits
  // The correlation's range keeps the rounded value inside FR_W bits, so nothing saturates.
  for (genvar e = 0; e < 2; e++) begin : g_round
    assign rounded_re[e] = $unsigned(($signed(in_re[e]) + ROUND_HALF) >>> ROUND_SHIFT);
    assign rounded_im[e] = $unsigned(($signed(in_im[e]) + ROUND_HALF) >>> ROUND_SHIFT);
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < 2; e++) begin
      fr_re[e] <= rounded_re[e][FR_W-1:0];
      fr_im[e] <= rounded_im[e][FR_W-1:0];
    end
  end

  // Square the rounded parts
  for (genvar e = 0; e < 2; e++) begin : g_square
    ck_mul #(
        .A_W(FR_W),
        .B_W(FR_W)
    ) u_square_re (
        .clk(clk),
        .a  ($signed(fr_re[e])),
        .b  ($signed(fr_re[e])),
        .p  (square_re[e])
    );

    ck_mul #(
        .A_W(FR_W),
        .B_W(FR_W)
    ) u_square_im (
        .clk(clk),
        .a  ($signed(fr_im[e])),
        .b  ($signed(fr_im[e])),
        .p  (square_im[e])
    );
  end

  // Add the squares
  always_ff @(posedge clk) begin
    for (int e = 0; e < 2; e++) begin
      out_power[e] <= $unsigned(POWER_W'(square_re[e]) + POWER_W'(square_im[e]));
    end
  end

  // Carry the rounded parts beside the products
  always_ff @(posedge clk) begin
    fr_re_pipe[0] <= fr_re;
    fr_im_pipe[0] <= fr_im;
    for (int unsigned d = 1; d <= MUL_LATENCY; d++) begin
      fr_re_pipe[d] <= fr_re_pipe[d-1];
      fr_im_pipe[d] <= fr_im_pipe[d-1];
    end
    pidx_pipe[0] <= in_pidx;
    for (int unsigned d = 1; d < LATENCY; d++) begin
      pidx_pipe[d] <= pidx_pipe[d-1];
    end
  end

  assign out_fr_re = fr_re_pipe[MUL_LATENCY];
  assign out_fr_im = fr_im_pipe[MUL_LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LATENCY-2:0], in_valid};
    end
  end

  assign out_valid = valid_pipe[LATENCY-1];
  assign out_pidx  = pidx_pipe[LATENCY-1];

  // Assertions
`ifndef SYNTHESIS
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY out_valid)
  else $error("ck_timing_power: valid lost in the pipeline");

  for (genvar e = 0; e < 2; e++) begin : g_round_check
    a_round_range :
    assert property (@(posedge clk) disable iff (!rst_n) in_valid && !$isunknown(
        {in_re[e], in_im[e]}
    ) |-> rounded_re[e][CORR_W-1:FR_W-1] == {(CORR_W - FR_W + 1) {rounded_re[e][FR_W-1]}} &&
        rounded_im[e][CORR_W-1:FR_W-1] == {(CORR_W - FR_W + 1) {rounded_im[e][FR_W-1]}})
    else $error("ck_timing_power: rounded correlation outside FR_W bits");
  end
`endif

endmodule
