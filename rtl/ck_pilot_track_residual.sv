// Pilot residual sums

module ck_pilot_track_residual
  import ck_pkg::*;
  import ck_arith_pkg::*;
#(
    localparam int unsigned CENTRED_W = 14,
    localparam int unsigned SE_W = 18,
    localparam int unsigned SKE_W = 31
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  ck_pilot_table_t                   pilot_table,
    input  logic signed     [  CENTRED_W-1:0] centred     [NUM_PILOTS],
    input  logic                              clear,
    input  logic                              issue,
    input  logic signed     [    ANGLE_W-1:0] angle,
    input  logic            [PILOT_IDX_W-1:0] index,
    input  logic            [    ANGLE_W-1:0] phase_quant,
    input  logic signed     [    SLOPE_W-1:0] slope_quant,
    output logic            [  PILOT_IDX_W:0] summed,
    output logic signed     [       SE_W-1:0] sum_error,
    output logic signed     [      SKE_W-1:0] sum_weighted
);

  localparam int unsigned BIN_K_W = 10;
  localparam int unsigned ERROR_W = 14;
  localparam int unsigned ANGLE_PROD_W = SLOPE_W + BIN_K_W;
  localparam int unsigned WEIGHT_PROD_W = CENTRED_W + ERROR_W;
  localparam int unsigned RESIDUAL_DEPTH = 8;
  localparam logic signed [ERROR_W-1:0] ERROR_LIMIT = (1 << 13) - 1;
  localparam logic signed [ERROR_W-1:0] ERROR_FLOOR = -(1 << 13);

  // Read a table bin as a signed bin number
  function automatic logic signed [BIN_K_W-1:0] signed_bin(input logic [BIN_IDX_W-1:0] bin);
    return $signed({bin[BIN_IDX_W-1], bin});
  endfunction

  logic [RESIDUAL_DEPTH:1] residual_valid_q;
  logic signed [ANGLE_W-1:0] read_angle_q;
  logic [PILOT_IDX_W-1:0] read_index_q;
  logic signed [ANGLE_W-1:0] theta_q[2:5];
  logic signed [BIN_K_W-1:0] bin_k_q;
  logic signed [CENTRED_W-1:0] centred_q[2:6];
  logic signed [ANGLE_PROD_W-1:0] angle_prod;
  logic [ANGLE_W+7:0] pred_fine;
  logic [ANGLE_W-1:0] pred_q;
  logic signed [ANGLE_W-1:0] error_wrap;
  logic signed [ERROR_W-1:0] error_q;
  logic signed [WEIGHT_PROD_W-1:0] weighted;
  logic unused_bits;

  // Accumulate the residuals of the symbol
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      summed           <= '0;
      residual_valid_q <= '0;
      sum_error        <= '0;
      sum_weighted     <= '0;
    end else begin
      residual_valid_q <= {residual_valid_q[RESIDUAL_DEPTH-1:1], issue};
      if (clear) begin
        summed       <= '0;
        sum_error    <= '0;
        sum_weighted <= '0;
      end else begin
        if (residual_valid_q[6]) begin
          sum_error <= sum_error + SE_W'(error_q);
        end
        if (residual_valid_q[8]) begin
          sum_weighted <= SKE_W'(fast_add(ADD_MAX_W'(sum_weighted), ADD_MAX_W'(weighted), 1'b0));
          summed <= summed + 1'b1;
        end
      end
    end
  end

  // Look up the bin and centred weight of each issued pilot
  always_ff @(posedge clk) begin
    read_angle_q <= angle;
    read_index_q <= index;
    theta_q[2]   <= read_angle_q;
    bin_k_q      <= signed_bin(pilot_table[read_index_q].bin);
    centred_q[2] <= centred[read_index_q];
    for (int unsigned s = 3; s <= 5; s++) begin
      theta_q[s] <= theta_q[s-1];
    end
    for (int unsigned s = 3; s <= 6; s++) begin
      centred_q[s] <= centred_q[s-1];
    end
  end

  // Form the predicted phase of the pilot
  ck_mul #(
      .A_W(SLOPE_W),
      .B_W(BIN_K_W)
  ) u_pilot_angle (
      .clk(clk),
      .a  (slope_quant),
      .b  (bin_k_q),
      .p  (angle_prod)
  );

  assign pred_fine = {phase_quant, 8'h80} + $unsigned((ANGLE_W + 8)'(angle_prod));

  always_ff @(posedge clk) begin
    pred_q <= pred_fine[ANGLE_W+7:8];
  end

  // Clip the residual to an eighth of a turn
  assign error_wrap = theta_q[5] - $signed(pred_q);

  always_ff @(posedge clk) begin
    if (error_wrap > ANGLE_W'(ERROR_LIMIT)) begin
      error_q <= ERROR_LIMIT;
    end else if (error_wrap < ANGLE_W'(ERROR_FLOOR)) begin
      error_q <= ERROR_FLOOR;
    end else begin
      error_q <= $signed(error_wrap[ERROR_W-1:0]);
    end
  end

  ck_mul #(
      .A_W(CENTRED_W),
      .B_W(ERROR_W)
  ) u_weight (
      .clk(clk),
      .a  (centred_q[6]),
      .b  (error_q),
      .p  (weighted)
  );

  // Bits below the kept part of the predicted phase
  assign unused_bits = ^{angle_prod[ANGLE_PROD_W-1:ANGLE_W+8], pred_fine[7:0]};

  // Assertions
  residuals_of_one_symbol :
  assert property (@(posedge clk) disable iff (!rst_n) summed <= (PILOT_IDX_W + 1)'(NUM_PILOTS));

endmodule
