// Split running window sum

module ck_detect_window_sum #(
    parameter int unsigned DIFF_W = 24,
    parameter int unsigned SUM_W  = 29
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic signed [  DIFF_W:0] pair_diff,
    input  logic signed [DIFF_W-1:0] first_diff,
    output logic signed [ SUM_W-1:0] sum_first,
    output logic signed [ SUM_W-1:0] sum_second
);

  localparam int unsigned LO_W = SUM_W / 2;
  localparam int unsigned HI_W = SUM_W - LO_W;

  logic signed [SUM_W-1:0] pair_wide;
  logic signed [SUM_W-1:0] first_wide;
  logic [LO_W:0] acc_lo_next;
  logic [LO_W:0] first_lo_next;
  logic [LO_W-1:0] acc_lo_q;
  logic [LO_W-1:0] acc_lo_d_q;
  logic acc_carry_q;
  logic [HI_W-1:0] acc_hi_q;
  logic [HI_W-1:0] pair_hi_q;
  logic [LO_W-1:0] first_lo_q;
  logic [LO_W-1:0] first_lo_d_q;
  logic first_carry_q;
  logic [HI_W-1:0] first_hi_q;
  logic [HI_W-1:0] first_sum_hi_q;

  assign pair_wide = SUM_W'(pair_diff);
  assign first_wide = SUM_W'(first_diff);

  // Add the low halves and keep their carries
  // The high half of the running sum trails the low half by one cycle, so the sum of the
  // first sample meets the running sum of the pair before it.
  assign acc_lo_next = {1'b0, acc_lo_q} + {1'b0, pair_wide[LO_W-1:0]};
  assign first_lo_next = {1'b0, acc_lo_q} + {1'b0, first_wide[LO_W-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_lo_q <= '0;
      acc_carry_q <= 1'b0;
      pair_hi_q <= '0;
    end else begin
      acc_lo_q <= acc_lo_next[LO_W-1:0];
      acc_carry_q <= acc_lo_next[LO_W];
      pair_hi_q <= pair_wide[SUM_W-1:LO_W];
    end
  end

  always_ff @(posedge clk) begin
    first_lo_q <= first_lo_next[LO_W-1:0];
    first_carry_q <= first_lo_next[LO_W];
    first_hi_q <= first_wide[SUM_W-1:LO_W];
  end

  // Add the high halves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_hi_q <= '0;
    end else begin
      acc_hi_q <= acc_hi_q + pair_hi_q + HI_W'(acc_carry_q);
    end
  end

  always_ff @(posedge clk) begin
    first_sum_hi_q <= acc_hi_q + first_hi_q + HI_W'(first_carry_q);
    first_lo_d_q <= first_lo_q;
    acc_lo_d_q <= acc_lo_q;
  end

  assign sum_first  = $signed({first_sum_hi_q, first_lo_d_q});
  assign sum_second = $signed({acc_hi_q, acc_lo_d_q});

  // Assertions
`ifndef SYNTHESIS
  logic [1:0] settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= '0;
    end else begin
      settled_q <= {settled_q[0], 1'b1};
    end
  end

  property p_running_sum;
    @(posedge clk) disable iff (!rst_n) settled_q[1] |-> sum_second == $past(
        sum_second
    ) + $past(
        pair_wide, 2
    );
  endproperty
  assert property (p_running_sum)
  else $error("ck_detect_window_sum: split halves do not add up to the running sum");
`endif

endmodule
