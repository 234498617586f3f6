// Fine timing energy window sum

module ck_timing_sum
  import ck_pkg::*;
#(
    parameter int unsigned LAMBDA_W = 25,
    parameter int unsigned S_W      = 31,
    parameter int unsigned NC_W     = 7
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            active,
    input  logic [SIDX_W-1:0]               first,
    input  logic [  NC_W-1:0]               nc,
    input  logic                            in_valid,
    input  logic [PIDX_W-1:0]               in_pidx,
    input  logic [       1:0][LAMBDA_W-1:0] in_lambda,
    output logic                            late,
    output logic                            out_valid,
    output logic [PIDX_W-1:0]               out_pidx,
    output logic [       1:0][     S_W-1:0] out_sum
);

  localparam int unsigned MAX_NC = 64;
  localparam int unsigned HISTORY_PAIRS = MAX_NC / 2;
  localparam int unsigned TAP_COUNT = 1 << (NC_W - 1);
  localparam int unsigned DIFF_W = LAMBDA_W + 1;
  localparam int unsigned STEP_W = LAMBDA_W + 2;
  localparam int unsigned ACC_W = 32;
  localparam int unsigned LOW_W = ACC_W / 2;
  localparam int unsigned HIGH_W = ACC_W - LOW_W;

  typedef logic [1:0][LAMBDA_W-1:0] lambda_pair_t;

  logic         [       SIDX_W-1:0]             distance_even;
  logic         [       SIDX_W-1:0]             distance_odd;
  logic                                         mask_valid;
  logic         [       PIDX_W-1:0]             mask_pidx;
  lambda_pair_t                                 mask_lambda;
  logic                                         opened;
  lambda_pair_t [HISTORY_PAIRS-1:0]             history;
  lambda_pair_t [    TAP_COUNT-1:0]             taps;
  logic         [         NC_W-2:0]             half_nc;
  logic         [         NC_W-2:0]             half_nc_next;
  logic                                         tap_valid;
  logic         [       PIDX_W-1:0]             tap_pidx;
  lambda_pair_t                                 tap_new;
  lambda_pair_t                                 tap_old;
  logic                                         diff_valid;
  logic         [       PIDX_W-1:0]             diff_pidx;
  logic signed  [       DIFF_W-1:0]             diff_even;
  logic signed  [       DIFF_W-1:0]             diff_odd;
  logic                                         step_valid;
  logic         [       PIDX_W-1:0]             step_pidx;
  logic         [              1:0][STEP_W-1:0] step;
  logic signed  [       DIFF_W-1:0]             odd_before;
  logic                                         low_valid;
  logic         [       PIDX_W-1:0]             low_pidx;
  logic         [              1:0][   LOW_W:0] acc_low;
  logic         [              1:0][HIGH_W-1:0] step_high;
  logic                                         high_valid;
  logic         [       PIDX_W-1:0]             high_pidx;
  logic         [              1:0][HIGH_W-1:0] acc_high;
  logic         [              1:0][ LOW_W-1:0] acc_low_q;
  logic         [              1:0][ ACC_W-1:0] total;
  logic                                         mid_valid;
  logic         [       PIDX_W-1:0]             mid_pidx;
  logic         [        ACC_W-1:0]             total_now;
  logic         [          S_W-1:0]             total_before;
  logic         [          S_W-1:0]             total_mid;
  logic         [              1:0][ ACC_W-1:0] step_wide;

  assign half_nc = nc[NC_W-1:1];
  assign half_nc_next = half_nc + 1'b1;

  // Mask positions before the first
  // The first valid pair after opening tells whether the first position was already gone.
  assign distance_even = {in_pidx, 1'b0} - first;
  assign distance_odd = {in_pidx, 1'b1} - first;

  always_ff @(posedge clk) begin
    mask_pidx <= in_pidx;
    mask_lambda[0] <= active && !distance_even[SIDX_W-1] ? in_lambda[0] : '0;
    mask_lambda[1] <= active && !distance_odd[SIDX_W-1] ? in_lambda[1] : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_valid <= 1'b0;
      opened <= 1'b0;
      late <= 1'b0;
    end else begin
      mask_valid <= in_valid;
      if (!active) begin
        opened <= 1'b0;
        late   <= 1'b0;
      end else if (in_valid && !opened) begin
        opened <= 1'b1;
        late   <= !distance_even[SIDX_W-1] && distance_even != '0;
      end
    end
  end

  // Keep the past lambda pairs
  always_ff @(posedge clk) begin
    if (!active) begin
      history <= '0;
    end else if (mask_valid) begin
      history[0] <= mask_lambda;
      for (int unsigned p = 1; p < HISTORY_PAIRS; p++) begin
        history[p] <= history[p-1];
      end
    end
  end

  // Number the pairs by age, the current one first
  // Ages past the history read zero so that every tap index is defined.
  assign taps[0] = mask_lambda;
  assign taps[HISTORY_PAIRS:1] = history;
  assign taps[TAP_COUNT-1:HISTORY_PAIRS+1] = '0;

  // Select the lambda pair leaving the window
  // For an odd Nc the leaving positions straddle two pairs.
  always_ff @(posedge clk) begin
    tap_pidx <= mask_pidx;
    tap_new  <= mask_lambda;
    if (nc[0]) begin
      tap_old[0] <= taps[half_nc_next][1];
      tap_old[1] <= taps[half_nc][0];
    end else begin
      tap_old <= taps[half_nc];
    end
  end

  // Form the change of the sum
  always_ff @(posedge clk) begin
    diff_pidx <= tap_pidx;
    diff_even <= $signed({1'b0, tap_new[0]}) - $signed({1'b0, tap_old[0]});
    diff_odd  <= $signed({1'b0, tap_new[1]}) - $signed({1'b0, tap_old[1]});
  end

  // Step both running sums
  // Sum 0 ends at the odd position of a pair. Sum 1 ends at the even position, so it takes the
  // odd change of the pair before.
  always_ff @(posedge clk) begin
    step_pidx <= diff_pidx;
    step[0]   <= $unsigned(STEP_W'(diff_even) + STEP_W'(diff_odd));
    step[1]   <= $unsigned(STEP_W'(diff_even) + STEP_W'(odd_before));
  end

  always_ff @(posedge clk) begin
    if (!active) begin
      odd_before <= '0;
    end else if (diff_valid) begin
      odd_before <= diff_odd;
    end
  end

  // Accumulate in two halves
  // The high half adds the low half's carry one cycle later, which keeps each add at 16 bits.
  always_ff @(posedge clk) begin
    for (int r = 0; r < 2; r++) begin
      if (!active) begin
        acc_low[r]   <= '0;
        acc_high[r]  <= '0;
        acc_low_q[r] <= '0;
      end else begin
        if (step_valid) begin
          acc_low[r] <= {1'b0, acc_low[r][LOW_W-1:0]} + {1'b0, step_wide[r][LOW_W-1:0]};
        end
        if (low_valid) begin
          acc_high[r]  <= acc_high[r] + step_high[r] + HIGH_W'(acc_low[r][LOW_W]);
          acc_low_q[r] <= acc_low[r][LOW_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    low_pidx  <= step_pidx;
    high_pidx <= low_pidx;
    for (int r = 0; r < 2; r++) begin
      step_high[r] <= step_wide[r][ACC_W-1:LOW_W];
    end
  end

  for (genvar r = 0; r < 2; r++) begin : g_total
    assign step_wide[r] = $unsigned(ACC_W'($signed(step[r])));
    assign total[r] = {acc_high[r], acc_low_q[r]};
  end

  // Keep the end-of-pair sum of the pair before
  always_ff @(posedge clk) begin
    if (!active) begin
      total_now <= '0;
      total_before <= '0;
    end else if (high_valid) begin
      total_now <= total[0];
      total_before <= S_W'(total_now);
    end
    total_mid <= S_W'(total[1]);
    mid_pidx  <= high_pidx;
  end

  // Pair the sums by position
  always_ff @(posedge clk) begin
    out_pidx <= mid_pidx - PIDX_W'(half_nc);
    if (nc[0]) begin
      out_sum[0] <= total_mid;
      out_sum[1] <= S_W'(total_now);
    end else begin
      out_sum[0] <= total_before;
      out_sum[1] <= total_mid;
    end
  end

  // Valid pipeline
  // A pair in flight when the search closes is dropped, so a search that opens at once after
  // an abort never adds a step of the one before.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_valid  <= 1'b0;
      diff_valid <= 1'b0;
      step_valid <= 1'b0;
      low_valid  <= 1'b0;
      high_valid <= 1'b0;
      mid_valid  <= 1'b0;
      out_valid  <= 1'b0;
    end else begin
      tap_valid  <= mask_valid && active;
      diff_valid <= tap_valid && active;
      step_valid <= diff_valid && active;
      low_valid  <= step_valid && active;
      high_valid <= low_valid && active;
      mid_valid  <= high_valid;
      out_valid  <= mid_valid;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_sum_range :
  assert property (@(posedge clk) disable iff (!rst_n) mid_valid && active |-> !total_now[ACC_W-1])
  else $error("ck_timing_sum: running sum left its range");

  a_nc_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      active |-> nc != '0 && nc <= NC_W'(unsigned'(MAX_NC)))
  else $error("ck_timing_sum: Nc outside 1 to 64");
`endif

endmodule
