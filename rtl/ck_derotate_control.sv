// Derotator correction and window grid

module ck_derotate_control
  import ck_pkg::*;
#(
    parameter type corr_t = ck_nco_corr_t
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   smp_valid,
    input  logic                                   in_valid,
    input  logic          [ PIDX_W-1:0]            in_pidx,
    input  logic                                   acq_valid,
    input  logic signed   [  NCO_W-1:0]            acq_incr,
    input  logic                                   plan_valid,
    input  logic          [ SIDX_W-1:0]            plan_start_sidx,
    input  logic                                   plan_pkt,
    input  ck_ctx_slots_t                          ctx_slots,
    input  logic          [        1:0]            corr_valid,
    input  corr_t                                  corr           [2],
    input  logic          [SYM_CNT_W:0]            corr_win       [2],
    input  logic                                   slip_valid,
    input  logic                                   slip_pkt,
    input  logic                                   slip_late,
    input  logic          [SYM_CNT_W:0]            slip_win,
    input  logic                                   seq_abort,
    output logic                                   step_first,
    output logic                                   step_hit,
    output logic                                   step_odd,
    output logic          [  NCO_W-1:0]            step_a,
    output logic          [  NCO_W-1:0]            step_b,
    output logic          [        1:0][VER_W-1:0] step_ver,
    output logic          [ PIDX_W-1:0]            acq_origin
);

  localparam int unsigned GRID_W = SYM_CNT_W + 1;
  localparam int unsigned PERIOD_W = 11;
  localparam int unsigned HALF_W = NCO_W / 2;
  localparam int unsigned SETTLE_CYCLES = 3;
  localparam int unsigned AGE_W = 2;
  localparam int unsigned ACQ_LATENCY = 44;
  localparam int unsigned GAP_CNT_W = 6;
  localparam logic [GRID_W-1:0] LAND_DISTANCE = GRID_W'(3'd6);
  localparam logic [SIDX_W-1:0] ONE_SAMPLE = SIDX_W'(1'b1);

  typedef enum logic [1:0] {
    GRID_IDLE  = 2'd0,
    GRID_CATCH = 2'd1,
    GRID_TRACK = 2'd2
  } grid_state_e;

  // Control inputs
  logic acq_q;
  logic signed [NCO_W-1:0] acq_incr_q;
  logic plan_q;
  logic [SIDX_W-1:0] plan_start_q;
  logic plan_pkt_q;
  logic [PERIOD_W-1:0] plan_period_q;
  logic [GRID_W-1:0] plan_last_q;
  logic [1:0] corr_valid_q;
  corr_t corr_q[2];
  logic [GRID_W-1:0] corr_land_q[2];
  logic [GRID_W-1:0] corr_land[2];
  logic [1:0] land_inside_q;
  logic slip_q;
  logic slip_pkt_q;
  logic slip_late_q;
  logic [GRID_W-1:0] slip_win_q;
  logic [GRID_W-1:0] slip_before_q;
  logic abort_q;

  // Acquisition origin
  logic [ACQ_LATENCY:0] smp_hist_q;
  logic [GAP_CNT_W-1:0] gap_count_q;
  logic armed_q;
  logic [PIDX_W-1:0] origin_q;
  logic [NCO_W-1:0] acq_keep_q;
  logic origin_hit;

  // Increment state
  logic [NCO_W-1:0] inc_q;
  logic [NCO_W-1:0] base_q;
  logic [HALF_W-1:0] total_lo_q;
  logic [HALF_W-1:0] total_hi_q;
  logic total_carry_q;
  logic total_clear;
  logic [HALF_W-1:0] next_lo_q;
  logic [HALF_W-1:0] next_lo_d_q;
  logic [HALF_W-1:0] next_hi_q;
  logic next_carry_q;
  logic [HALF_W-1:0] pair_lo_q;
  logic [HALF_W-1:0] pair_lo_d_q;
  logic [HALF_W-1:0] pair_hi_q;
  logic pair_carry_q;
  logic [NCO_W-1:0] inc_next;
  logic [NCO_W-1:0] inc_pair;
  logic pend_valid_q;
  logic [AGE_W-1:0] pend_age_q;
  logic [VER_W-1:0] ver_q;
  logic [1:0] accept;
  logic [NCO_W-1:0] accept_delta[2];
  logic [HALF_W+1:0] accept_lo;
  logic [HALF_W+1:0] lo_one[2];
  logic [HALF_W+1:0] lo_both;
  logic [HALF_W-1:0] sum_lo_q;
  logic [1:0] sum_carry_q;
  logic [HALF_W-1:0] delta_hi_q[2];
  logic [HALF_W-1:0] sum_hi_q;
  logic sum_valid_q;
  logic ready;
  logic [GRID_W-1:0] pend_win_q;
  logic [GRID_W-1:0] accept_land;

  // Grid state
  grid_state_e grid_q;
  logic [SIDX_W-1:0] bound_q;
  logic [GRID_W-1:0] bound_k_q;
  logic [GRID_W-1:0] last_k_q;
  logic [PERIOD_W-1:0] period_q;
  logic grid_pkt_q;
  logic [SIDX_W-1:0] next_sidx_q;
  logic [SIDX_W-1:0] position;
  logic [SIDX_W-1:0] bound_gap;
  logic bound_behind;
  logic in_pair;
  logic hit;
  logic hit_odd;
  logic step_bound;
  logic slip_take;
  logic slip_now;
  logic slip_pend_q;
  logic slip_pend_late_q;
  logic [GRID_W-1:0] slip_pend_before_q;
  logic slip_due;
  logic slip_due_late;
  logic [SIDX_W-1:0] slip_step;

  // Step stage
  logic step_first_q;
  logic step_hit_q;
  logic step_odd_q;
  logic [NCO_W-1:0] step_a_q;
  logic [NCO_W-1:0] step_b_q;
  logic [1:0][VER_W-1:0] step_ver_q;

  // Register the acquisition, plan, corrections and abort
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_q <= 1'b0;
      plan_q <= 1'b0;
      corr_valid_q <= '0;
      slip_q <= 1'b0;
      abort_q <= 1'b0;
    end else begin
      acq_q <= acq_valid;
      plan_q <= plan_valid;
      corr_valid_q <= corr_valid;
      slip_q <= slip_valid;
      abort_q <= seq_abort;
    end
  end

  always_ff @(posedge clk) begin
    acq_incr_q <= acq_incr;
    plan_start_q <= plan_start_sidx;
    plan_pkt_q <= plan_pkt;
    plan_period_q <= symbol_period(ctx_slots[plan_pkt].cp_long);
    plan_last_q <= GRID_W'(ctx_slots[plan_pkt].num_data) + GRID_W'(2'd2);
    corr_q <= corr;
    corr_land_q <= corr_land;
    slip_pkt_q <= slip_pkt;
    slip_late_q <= slip_late;
    slip_win_q <= slip_win;
    slip_before_q <= slip_win - 1'b1;
  end

  // Check each landing window against the grid of the next cycle
  // The compare is taken a cycle early, off the acceptance path. A plan in this cycle sets
  // the grid of the next one.
  for (genvar i = 0; i < 2; i++) begin : g_land
    assign corr_land[i] = corr_win[i] + LAND_DISTANCE;

    always_ff @(posedge clk) begin
      land_inside_q[i] <= corr_land[i] < (plan_q ? plan_last_q : last_k_q);
    end
  end

  // Count the gap cycles behind the detector's acquisition
  // acq_valid belongs to the pair presented ACQ_LATENCY cycles earlier. The origin lies 45
  // pairs after that pair, which is the next pair plus the gaps in between.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      smp_hist_q  <= '1;
      gap_count_q <= '0;
    end else begin
      smp_hist_q  <= {smp_hist_q[ACQ_LATENCY-1:0], smp_valid};
      gap_count_q <= gap_count_q + GAP_CNT_W'(!smp_valid) - GAP_CNT_W'(!smp_hist_q[ACQ_LATENCY-1]);
    end
  end

  // Hold the acquisition until its origin pair
  assign origin_hit = armed_q && in_valid && in_pidx == origin_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      origin_q <= '0;
      acq_keep_q <= '0;
    end else if (acq_q) begin
      armed_q <= 1'b1;
      origin_q <= position[SIDX_W-1:1] + PIDX_W'(gap_count_q);
      acq_keep_q <= $unsigned(acq_incr_q);
    end else if (origin_hit) begin
      armed_q <= 1'b0;
    end
  end

  assign acq_origin = origin_q;

  // Accept corrections of the running packet
  for (genvar i = 0; i < 2; i++) begin : g_accept
    assign accept[i] = corr_valid_q[i] && grid_q != GRID_IDLE && corr_q[i].pkt == grid_pkt_q &&
        !acq_q && !abort_q && land_inside_q[i];
  end

  assign accept_land = accept[0] ? corr_land_q[0] : corr_land_q[1];

  // Negate the accepted deltas, since a delta is the measured error that the increment must lose
  for (genvar i = 0; i < 2; i++) begin : g_accept_delta
    assign accept_delta[i] = accept[i] ? ~$unsigned(corr_q[i].delta) : '0;
  end

  // Add the lower halves for every accept pattern and pick one after the adders, which keeps
  // the acceptance decision off the adder's carry path.
  for (genvar i = 0; i < 2; i++) begin : g_lo_one
    assign lo_one[i] = {2'b00, ~corr_q[i].delta[HALF_W-1:0]} + (HALF_W + 2)'(1);
  end

  assign lo_both = {2'b00, ~corr_q[0].delta[HALF_W-1:0]} + {2'b00, ~corr_q[1].delta[HALF_W-1:0]}
      + (HALF_W + 2)'(2);

  always_comb begin
    unique case (accept)
      2'b01:   accept_lo = lo_one[0];
      2'b10:   accept_lo = lo_one[1];
      2'b11:   accept_lo = lo_both;
      default: accept_lo = '0;
    endcase
  end

  // Add the accepted deltas, the upper half one cycle after the lower half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_q <= 1'b0;
      sum_lo_q <= '0;
      sum_carry_q <= '0;
      delta_hi_q <= '{default: '0};
      sum_hi_q <= '0;
    end else begin
      sum_valid_q <= |accept;
      sum_lo_q <= accept_lo[HALF_W-1:0];
      sum_carry_q <= accept_lo[HALF_W+1:HALF_W];
      delta_hi_q[0] <= accept_delta[0][NCO_W-1:HALF_W];
      delta_hi_q[1] <= accept_delta[1][NCO_W-1:HALF_W];
      sum_hi_q <= delta_hi_q[0] + delta_hi_q[1] + HALF_W'(sum_carry_q);
    end
  end

  // Find the next position and the boundary in the input pair
  assign position = in_valid ? {in_pidx + 1'b1, 1'b0} : next_sidx_q;
  assign bound_gap = bound_q - position;
  assign bound_behind = bound_gap[SIDX_W-1];
  assign in_pair = in_valid && in_pidx == bound_q[SIDX_W-1:1];
  assign ready = pend_valid_q && pend_age_q >= AGE_W'(SETTLE_CYCLES) && !sum_valid_q;
  assign hit = grid_q == GRID_TRACK && in_pair && ready && bound_k_q == pend_win_q && !abort_q;
  assign hit_odd = bound_q[0];
  assign step_bound = grid_q == GRID_TRACK ? in_pair : grid_q == GRID_CATCH && bound_behind;

  // Take the framer's slips of the running packet
  assign slip_take = slip_q && grid_q != GRID_IDLE && slip_pkt_q == grid_pkt_q && !acq_q && !abort_q
      && !plan_q;
  assign slip_now = slip_take && slip_win_q == bound_k_q && !step_bound;
  assign slip_due = slip_take && slip_before_q == bound_k_q ||
      slip_pend_q && slip_pend_before_q == bound_k_q;
  assign slip_due_late = slip_take && slip_before_q == bound_k_q ? slip_late_q : slip_pend_late_q;
  assign slip_step = slip_due ? (slip_due_late ? ONE_SAMPLE : -ONE_SAMPLE) : '0;

  // Follow the window grid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_q <= GRID_IDLE;
      bound_q <= '0;
      bound_k_q <= '0;
      last_k_q <= '0;
      period_q <= '0;
      grid_pkt_q <= 1'b0;
      next_sidx_q <= '0;
      slip_pend_q <= 1'b0;
      slip_pend_late_q <= 1'b0;
      slip_pend_before_q <= '0;
    end else begin
      if (in_valid) begin
        next_sidx_q <= {in_pidx + 1'b1, 1'b0};
      end
      if (acq_q || abort_q) begin
        grid_q <= GRID_IDLE;
        slip_pend_q <= 1'b0;
      end else if (plan_q) begin
        grid_q <= GRID_CATCH;
        bound_q <= plan_start_q;
        bound_k_q <= '0;
        last_k_q <= plan_last_q;
        period_q <= plan_period_q;
        grid_pkt_q <= plan_pkt_q;
        slip_pend_q <= 1'b0;
      end else begin
        if (step_bound) begin
          bound_q   <= bound_q + SIDX_W'(period_q) + slip_step;
          bound_k_q <= bound_k_q + 1'b1;
          if (bound_k_q == last_k_q) begin
            grid_q <= GRID_IDLE;
          end
        end else begin
          if (slip_now) begin
            bound_q <= bound_q + (slip_late_q ? ONE_SAMPLE : -ONE_SAMPLE);
          end
          if (grid_q == GRID_CATCH) begin
            grid_q <= GRID_TRACK;
          end
        end

        // Keep a slip for a later boundary
        if (step_bound && slip_due) begin
          slip_pend_q <= 1'b0;
        end
        if (slip_take && !slip_now && !(step_bound && slip_before_q == bound_k_q)) begin
          slip_pend_q <= 1'b1;
          slip_pend_late_q <= slip_late_q;
          slip_pend_before_q <= slip_before_q;
        end
      end
    end
  end

  // Add the accepted corrections since acquisition
  // Every 32-bit sum on this path is split into halves with a registered carry. The upper
  // half lags by a cycle. An acquisition leaves the grid idle for at least that cycle, so
  // one clear condition serves both halves.
  assign total_clear = acq_q || grid_q == GRID_IDLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_lo_q <= '0;
      total_hi_q <= '0;
      total_carry_q <= 1'b0;
    end else if (total_clear) begin
      total_lo_q <= '0;
      total_hi_q <= '0;
      total_carry_q <= 1'b0;
    end else begin
      {total_carry_q, total_lo_q} <= {1'b0, total_lo_q} + {1'b0, sum_lo_q};
      total_hi_q <= total_hi_q + sum_hi_q + HALF_W'(total_carry_q);
    end
  end

  // Form the next increment and the sum of both increments
  always_ff @(posedge clk) begin
    {next_carry_q, next_lo_q} <= {1'b0, base_q[HALF_W-1:0]} + {1'b0, total_lo_q};
    next_hi_q <= base_q[NCO_W-1:HALF_W] + total_hi_q + HALF_W'(next_carry_q);
    next_lo_d_q <= next_lo_q;
    {pair_carry_q, pair_lo_q} <= {1'b0, inc_q[HALF_W-1:0]} + {1'b0, next_lo_q};
    pair_hi_q <= inc_q[NCO_W-1:HALF_W] + next_hi_q + HALF_W'(pair_carry_q);
    pair_lo_d_q <= pair_lo_q;
  end

  assign inc_next = {next_hi_q, next_lo_d_q};
  assign inc_pair = {pair_hi_q, pair_lo_d_q};

  // Hold the increment, the pending flag and the version
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_q <= '0;
      base_q <= '0;
      pend_valid_q <= 1'b0;
      pend_age_q <= '0;
      ver_q <= '0;
      pend_win_q <= '0;
    end else begin
      if (acq_q) begin
        pend_valid_q <= 1'b0;
        pend_age_q   <= '0;
      end else begin
        if (hit) begin
          inc_q <= inc_next;
          ver_q <= ver_q + 1'b1;
        end
        if (grid_q == GRID_IDLE) begin
          base_q <= inc_q;
        end
        if (origin_hit) begin
          inc_q  <= acq_keep_q;
          base_q <= acq_keep_q;
          ver_q  <= '0;
        end
        if (|accept) begin
          pend_win_q <= accept_land;
        end
        if (grid_q == GRID_IDLE) begin
          pend_valid_q <= 1'b0;
        end else if (sum_valid_q) begin
          pend_valid_q <= 1'b1;
        end else if (hit) begin
          pend_valid_q <= 1'b0;
        end
        if (sum_valid_q) begin
          pend_age_q <= '0;
        end else if (pend_age_q != '1) begin
          pend_age_q <= pend_age_q + 1'b1;
        end
      end

      // Drop the pending correction at an abort
      // The increment, version and a held acquisition stay as they are, so that only the next
      // origin restarts the phase.
      if (abort_q) begin
        pend_valid_q <= 1'b0;
        pend_age_q   <= '0;
      end
    end
  end

  // Select the steps of the pair
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_first_q <= 1'b0;
    end else begin
      step_first_q <= origin_hit;
    end
  end

  always_ff @(posedge clk) begin
    step_hit_q <= hit;
    step_odd_q <= hit_odd;
    if (origin_hit) begin
      step_a_q   <= acq_keep_q;
      step_b_q   <= acq_keep_q << 1;
      step_ver_q <= '0;
    end else if (!hit) begin
      step_a_q   <= inc_q;
      step_b_q   <= inc_q << 1;
      step_ver_q <= {ver_q, ver_q};
    end else if (hit_odd) begin
      step_a_q   <= inc_q;
      step_b_q   <= inc_pair;
      step_ver_q <= {ver_q + 1'b1, ver_q};
    end else begin
      step_a_q   <= inc_next;
      step_b_q   <= inc_next << 1;
      step_ver_q <= {ver_q + 1'b1, ver_q + 1'b1};
    end
  end

  assign step_first = step_first_q;
  assign step_hit = step_hit_q;
  assign step_odd = step_odd_q;
  assign step_a = step_a_q;
  assign step_b = step_b_q;
  assign step_ver = step_ver_q;

  // Assertions
`ifndef SYNTHESIS
  property p_acq_pair_valid;
    @(posedge clk) disable iff (!rst_n) acq_q |-> smp_hist_q[ACQ_LATENCY];
  endproperty
  assert property (p_acq_pair_valid)
  else $error("ck_derotate_control: acquisition belongs to a cycle without a pair");

  property p_origin_outside_packet;
    @(posedge clk) disable iff (!rst_n) origin_hit |-> grid_q == GRID_IDLE;
  endproperty
  assert property (p_origin_outside_packet)
  else $error("ck_derotate_control: phase restarted while a packet grid runs");

  property p_landing_ahead;
    @(posedge clk) disable iff (!rst_n) |accept && grid_q == GRID_TRACK |-> accept_land > bound_k_q
        || accept_land == bound_k_q && !in_pair;
  endproperty
  assert property (p_landing_ahead)
  else $error("ck_derotate_control: correction arrived after the grid passed its landing window");

  property p_one_landing;
    @(posedge clk) disable iff (!rst_n)
      |accept |-> (accept != 2'b11 || corr_land_q[0] == corr_land_q[1])
        && (!(pend_valid_q || sum_valid_q) || accept_land == pend_win_q);
  endproperty
  assert property (p_one_landing)
  else $error("ck_derotate_control: corrections for two landing windows pending");

  property p_landing_settled;
    @(posedge clk) disable iff (!rst_n)
      grid_q == GRID_TRACK && in_pair && bound_k_q == pend_win_q && (pend_valid_q || sum_valid_q)
        |-> ready;
  endproperty
  assert property (p_landing_settled)
  else $error("ck_derotate_control: landing window reached before its correction settled");

  property p_step_only_at_landing;
    @(posedge clk) disable iff (!rst_n)
      hit |-> grid_q == GRID_TRACK && in_pair && bound_k_q == pend_win_q;
  endproperty
  assert property (p_step_only_at_landing)
  else $error("ck_derotate_control: increment stepped away from the landing window start");

  property p_slip_ahead;
    @(posedge clk) disable iff (!rst_n)
      slip_take |-> !slip_pend_q &&
        (slip_win_q > bound_k_q || slip_win_q == bound_k_q && !step_bound);
  endproperty
  assert property (p_slip_ahead)
  else $error("ck_derotate_control: slip moves a boundary the grid has passed");

  property p_catch_up_bounded;
    @(posedge clk) disable iff (!rst_n) grid_q == GRID_CATCH |-> ##[1:9] grid_q != GRID_CATCH;
  endproperty
  assert property (p_catch_up_bounded)
  else $error("ck_derotate_control: grid catch-up did not finish");

  property p_context_stable;
    @(posedge clk) disable iff (!rst_n) grid_q != GRID_IDLE && $past(
        grid_q != GRID_IDLE
    ) && !$past(
        plan_q
    ) |-> $stable(
        grid_pkt_q ? ctx_slots[1] : ctx_slots[0]
    );
  endproperty
  assert property (p_context_stable)
  else $error("ck_derotate_control: context of the running packet changed");

  // Remember an abort until the next plan
  logic aborted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborted_q <= 1'b0;
    end else if (abort_q) begin
      aborted_q <= 1'b1;
    end else if (plan_q) begin
      aborted_q <= 1'b0;
    end
  end

  property p_abort_drops_all;
    @(posedge clk) disable iff (!rst_n) abort_q || aborted_q |-> !(|accept) && !slip_take && !hit;
  endproperty
  assert property (p_abort_drops_all)
  else $error("ck_derotate_control: correction or slip taken after an abort");

  property p_abort_leaves_nothing;
    @(posedge clk) disable iff (!rst_n)
      aborted_q |-> grid_q == GRID_IDLE && !pend_valid_q && !sum_valid_q && !slip_pend_q;
  endproperty
  assert property (p_abort_leaves_nothing)
  else $error("ck_derotate_control: correction, slip or grid left running after an abort");
`endif

endmodule
