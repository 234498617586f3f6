// Derotator

module ck_derotate
  import ck_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_BUILD,
    parameter type corr_t = ck_nco_corr_t
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     smp_valid,
    input  logic            [ PIDX_W-1:0]            smp_pidx,
    input  ck_sample_pair_t                          smp_data       [CFG.num_ant],
    input  logic                                     acq_valid,
    input  logic signed     [  NCO_W-1:0]            acq_incr,
    input  logic                                     plan_valid,
    input  logic            [ SIDX_W-1:0]            plan_start_sidx,
    input  logic                                     plan_pkt,
    input  ck_ctx_slots_t                            ctx_slots,
    input  logic            [        1:0]            corr_valid,
    input  corr_t                                    corr           [          2],
    input  logic            [SYM_CNT_W:0]            corr_win       [          2],
    input  logic                                     slip_valid,
    input  logic                                     slip_pkt,
    input  logic                                     slip_late,
    input  logic            [SYM_CNT_W:0]            slip_win,
    output logic                                     rot_valid,
    output logic            [ PIDX_W-1:0]            rot_pidx,
    output ck_derot_pair_t                           rot_data       [CFG.num_ant],
    output logic            [        1:0][VER_W-1:0] rot_ver,
    output logic            [ PIDX_W-1:0]            acq_origin
);

  localparam int unsigned NUM_ANT = CFG.num_ant;
  localparam int unsigned GRID_W = SYM_CNT_W + 1;
  localparam int unsigned PERIOD_W = 11;
  localparam int unsigned PROD_W = SAMPLE_W + ANGLE_W + 1;
  localparam int unsigned ROUND_SHIFT = ANGLE_W - 2;
  localparam int unsigned ROUNDED_W = PROD_W - ROUND_SHIFT;
  localparam int unsigned HALF_W = NCO_W / 2;
  localparam int unsigned SETTLE_CYCLES = 3;
  localparam int unsigned AGE_W = 2;
  localparam int unsigned ACQ_LATENCY = 44;
  localparam int unsigned GAP_CNT_W = 6;
  localparam logic [GRID_W-1:0] LAND_DISTANCE = GRID_W'(3'd6);
  localparam logic [SIDX_W-1:0] ONE_SAMPLE = SIDX_W'(1'b1);
  localparam int unsigned SINCOS_STAGE = 4;
  localparam int unsigned CMUL_STAGE = SINCOS_STAGE + SINCOS_LATENCY;
  localparam int unsigned ROUND_STAGE = CMUL_STAGE + CMUL_LATENCY;
  localparam int unsigned OUT_STAGE = ROUND_STAGE + 2;
  localparam int unsigned TAG_DELAY = OUT_STAGE - SINCOS_STAGE;
  localparam int unsigned DATA_DELAY = CMUL_STAGE - SINCOS_STAGE;
  localparam logic signed [PROD_W-1:0] ROUND_HALF = PROD_W'(1) <<< (ROUND_SHIFT - 1);
  localparam logic signed [DEROT_W-1:0] DEROT_MAX = 2 ** (DEROT_W - 1) - 1;
  localparam logic signed [DEROT_W-1:0] DEROT_MIN = -(2 ** (DEROT_W - 1));

  typedef enum logic [1:0] {
    GRID_IDLE  = 2'd0,
    GRID_CATCH = 2'd1,
    GRID_TRACK = 2'd2
  } grid_state_e;

  // Input stage
  logic in_valid_q;
  logic [PIDX_W-1:0] in_pidx_q;
  ck_sample_pair_t in_data_q[NUM_ANT];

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
  logic s2_valid_q;
  logic s2_first_q;
  logic [PIDX_W-1:0] s2_pidx_q;
  logic [1:0][VER_W-1:0] s2_ver_q;
  logic [NCO_W-1:0] step_a_q;
  logic [NCO_W-1:0] step_b_q;
  logic s2_hit_q;
  logic s2_odd_q;
  ck_sample_pair_t s2_data_q[NUM_ANT];

  // Low phase stage
  logic [HALF_W-1:0] phase_lo_q;
  logic [HALF_W-1:0] base_lo;
  logic [HALF_W:0] sum_a_lo;
  logic [HALF_W:0] sum_b_lo;
  logic lo_valid_q;
  logic lo_first_q;
  logic [1:0][HALF_W-1:0] lo_phase_q;
  logic [1:0] lo_carry_q;
  logic [1:0][HALF_W-1:0] lo_step_hi_q;
  logic [1:0][NCO_W-1:0] lo_inc_q;
  logic [PIDX_W-1:0] lo_pidx_q;
  logic [1:0][VER_W-1:0] lo_ver_q;
  logic lo_hit_q;
  logic lo_odd_q;
  ck_sample_pair_t lo_data_q[NUM_ANT];

  // Full phase stage
  logic [HALF_W-1:0] phase_hi_q;
  logic [HALF_W-1:0] base_hi;
  logic [HALF_W-1:0] sum_hi[2];
  logic ph_valid_q;
  logic ph_first_q;
  logic [1:0][NCO_W-1:0] ph_phase_q;
  logic [1:0][NCO_W-1:0] ph_inc_q;
  logic [PIDX_W-1:0] ph_pidx_q;
  logic [1:0][VER_W-1:0] ph_ver_q;
  logic ph_hit_q;
  logic ph_odd_q;
  ck_sample_pair_t ph_data_q[NUM_ANT];

  // Rotation stages
  logic [TAG_DELAY-1:0] valid_pipe_q;
  logic [PIDX_W-1:0] pidx_pipe_q[TAG_DELAY];
  logic [1:0][VER_W-1:0] ver_pipe_q[TAG_DELAY];
  ck_sample_pair_t data_pipe_q[DATA_DELAY][NUM_ANT];
  logic signed [ANGLE_W-1:0] cos_value[2];
  logic signed [ANGLE_W-1:0] sin_value[2];
  logic signed [PROD_W-1:0] prod_re[NUM_ANT][2];
  logic signed [PROD_W-1:0] prod_im[NUM_ANT][2];
  logic signed [PROD_W-1:0] round_re_q[NUM_ANT][2];
  logic signed [PROD_W-1:0] round_im_q[NUM_ANT][2];

  // Saturate a rounded product to the output width
  function automatic logic signed [DEROT_W-1:0] saturate(input logic signed [PROD_W-1:0] value);
    logic signed [ROUNDED_W-1:0] shifted;
    shifted = ROUNDED_W'(value >>> ROUND_SHIFT);
    if (shifted > ROUNDED_W'(DEROT_MAX)) begin
      return DEROT_MAX;
    end
    if (shifted < ROUNDED_W'(DEROT_MIN)) begin
      return DEROT_MIN;
    end
    return DEROT_W'(shifted);
  endfunction

  // Register the input pair
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= smp_valid;
    end
  end

  always_ff @(posedge clk) begin
    in_pidx_q <= smp_pidx;
    in_data_q <= smp_data;
  end

  // Register the acquisition, plan and corrections
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_q <= 1'b0;
      plan_q <= 1'b0;
      corr_valid_q <= '0;
      slip_q <= 1'b0;
    end else begin
      acq_q <= acq_valid;
      plan_q <= plan_valid;
      corr_valid_q <= corr_valid;
      slip_q <= slip_valid;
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
  assign origin_hit = armed_q && in_valid_q && in_pidx_q == origin_q;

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
    assign accept[i] = corr_valid_q[i] && grid_q != GRID_IDLE && corr_q[i].pkt == grid_pkt_q && !acq_q
        && land_inside_q[i];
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
  assign position = in_valid_q ? {in_pidx_q + 1'b1, 1'b0} : next_sidx_q;
  assign bound_gap = bound_q - position;
  assign bound_behind = bound_gap[SIDX_W-1];
  assign in_pair = in_valid_q && in_pidx_q == bound_q[SIDX_W-1:1];
  assign ready = pend_valid_q && pend_age_q >= AGE_W'(SETTLE_CYCLES) && !sum_valid_q;
  assign hit = grid_q == GRID_TRACK && in_pair && ready && bound_k_q == pend_win_q;
  assign hit_odd = bound_q[0];
  assign step_bound = grid_q == GRID_TRACK ? in_pair : grid_q == GRID_CATCH && bound_behind;

  // Take the framer's slips of the running packet
  assign slip_take = slip_q && grid_q != GRID_IDLE && slip_pkt_q == grid_pkt_q && !acq_q && !plan_q;
  assign slip_now = slip_take && slip_win_q == bound_k_q && !step_bound;
  assign slip_due = slip_take && slip_before_q == bound_k_q || slip_pend_q && slip_pend_before_q == bound_k_q;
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
      if (in_valid_q) begin
        next_sidx_q <= {in_pidx_q + 1'b1, 1'b0};
      end
      if (acq_q) begin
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
    end
  end

  // Select the steps of the pair
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_first_q <= 1'b0;
    end else begin
      s2_valid_q <= in_valid_q;
      s2_first_q <= origin_hit;
    end
  end

  always_ff @(posedge clk) begin
    s2_pidx_q <= in_pidx_q;
    s2_data_q <= in_data_q;
    s2_hit_q  <= hit;
    s2_odd_q  <= hit_odd;
    if (origin_hit) begin
      step_a_q <= acq_keep_q;
      step_b_q <= acq_keep_q << 1;
      s2_ver_q <= '0;
    end else if (!hit) begin
      step_a_q <= inc_q;
      step_b_q <= inc_q << 1;
      s2_ver_q <= {ver_q, ver_q};
    end else if (hit_odd) begin
      step_a_q <= inc_q;
      step_b_q <= inc_pair;
      s2_ver_q <= {ver_q + 1'b1, ver_q};
    end else begin
      step_a_q <= inc_next;
      step_b_q <= inc_next << 1;
      s2_ver_q <= {ver_q + 1'b1, ver_q + 1'b1};
    end
  end

  // Advance the low half of the phase accumulator
  // The accumulator is split into halves with a registered carry, so the upper half of
  // every phase follows one cycle after its lower half.
  assign base_lo = s2_first_q ? '0 : phase_lo_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_lo_q <= '0;
      lo_valid_q <= 1'b0;
      lo_first_q <= 1'b0;
    end else begin
      lo_valid_q <= s2_valid_q;
      lo_first_q <= s2_first_q;
      if (s2_valid_q) begin
        phase_lo_q <= sum_b_lo[HALF_W-1:0];
      end
    end
  end

  assign sum_a_lo = {1'b0, base_lo} + {1'b0, step_a_q[HALF_W-1:0]};
  assign sum_b_lo = {1'b0, base_lo} + {1'b0, step_b_q[HALF_W-1:0]};

  always_ff @(posedge clk) begin
    lo_phase_q[0] <= sum_a_lo[HALF_W-1:0];
    lo_phase_q[1] <= sum_b_lo[HALF_W-1:0];
    lo_carry_q[0] <= sum_a_lo[HALF_W];
    lo_carry_q[1] <= sum_b_lo[HALF_W];
    lo_step_hi_q[0] <= step_a_q[NCO_W-1:HALF_W];
    lo_step_hi_q[1] <= step_b_q[NCO_W-1:HALF_W];
    lo_inc_q[0] <= step_a_q;
    lo_inc_q[1] <= step_b_q - step_a_q;
    lo_pidx_q <= s2_pidx_q;
    lo_ver_q <= s2_ver_q;
    lo_hit_q <= s2_hit_q;
    lo_odd_q <= s2_odd_q;
    lo_data_q <= s2_data_q;
  end

  // Advance the high half
  assign base_hi = lo_first_q ? '0 : phase_hi_q;

  for (genvar j = 0; j < 2; j++) begin : g_phase_hi
    assign sum_hi[j] = base_hi + lo_step_hi_q[j] + HALF_W'(lo_carry_q[j]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_hi_q <= '0;
      ph_valid_q <= 1'b0;
      ph_first_q <= 1'b0;
    end else begin
      ph_valid_q <= lo_valid_q;
      ph_first_q <= lo_first_q;
      if (lo_valid_q) begin
        phase_hi_q <= sum_hi[1];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < 2; j++) begin
      ph_phase_q[j] <= {sum_hi[j], lo_phase_q[j]};
    end
    ph_inc_q  <= lo_inc_q;
    ph_pidx_q <= lo_pidx_q;
    ph_ver_q  <= lo_ver_q;
    ph_hit_q  <= lo_hit_q;
    ph_odd_q  <= lo_odd_q;
    ph_data_q <= lo_data_q;
  end

  // Look up sine and cosine of both phases
  for (genvar j = 0; j < 2; j++) begin : g_sincos
    ck_sincos u_sincos (
        .clk     (clk),
        .in_phase(ph_phase_q[j][NCO_W-1-:ANGLE_W]),
        .out_cos (cos_value[j]),
        .out_sin (sin_value[j])
    );
  end

  // Delay the tag and the samples beside the lookup
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe_q <= '0;
    end else begin
      valid_pipe_q <= {valid_pipe_q[TAG_DELAY-2:0], ph_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    pidx_pipe_q[0] <= ph_pidx_q;
    ver_pipe_q[0]  <= ph_ver_q;
    data_pipe_q[0] <= ph_data_q;
    for (int unsigned i = 1; i < TAG_DELAY; i++) begin
      pidx_pipe_q[i] <= pidx_pipe_q[i-1];
      ver_pipe_q[i]  <= ver_pipe_q[i-1];
    end
    for (int unsigned i = 1; i < DATA_DELAY; i++) begin
      data_pipe_q[i] <= data_pipe_q[i-1];
    end
  end

  // Rotate every sample
  for (genvar a = 0; a < NUM_ANT; a++) begin : g_ant
    for (genvar j = 0; j < 2; j++) begin : g_sample
      ck_cmul #(
          .A_W(SAMPLE_W),
          .B_W(ANGLE_W)
      ) u_cmul (
          .clk   (clk),
          .conj_b(1'b0),
          .a_re  (data_pipe_q[DATA_DELAY-1][a][j].re),
          .a_im  (data_pipe_q[DATA_DELAY-1][a][j].im),
          .b_re  (cos_value[j]),
          .b_im  (sin_value[j]),
          .p_re  (prod_re[a][j]),
          .p_im  (prod_im[a][j])
      );

      // Round half up, then saturate
      always_ff @(posedge clk) begin
        round_re_q[a][j]  <= prod_re[a][j] + ROUND_HALF;
        round_im_q[a][j]  <= prod_im[a][j] + ROUND_HALF;
        rot_data[a][j].re <= saturate(round_re_q[a][j]);
        rot_data[a][j].im <= saturate(round_im_q[a][j]);
      end
    end
  end

  assign rot_valid = valid_pipe_q[TAG_DELAY-1];
  assign rot_pidx  = pidx_pipe_q[TAG_DELAY-1];
  assign rot_ver   = ver_pipe_q[TAG_DELAY-1];

  // Assertions
`ifndef SYNTHESIS
  logic [NCO_W-1:0] last_phase_q;
  logic [NCO_W-1:0] last_inc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_phase_q <= '0;
      last_inc_q   <= '0;
    end else if (ph_valid_q) begin
      last_phase_q <= ph_phase_q[1];
      last_inc_q   <= ph_inc_q[1];
    end
  end

  property p_phase_continuous;
    @(posedge clk) disable iff (!rst_n)
      ph_valid_q && !ph_first_q |-> ph_phase_q[0] == last_phase_q + ph_inc_q[0];
  endproperty
  assert property (p_phase_continuous)
  else $error("ck_derotate: phase of sample 0 is not the previous phase plus its increment");

  property p_phase_first;
    @(posedge clk) disable iff (!rst_n) ph_valid_q && ph_first_q |-> ph_phase_q[0] == ph_inc_q[0];
  endproperty
  assert property (p_phase_first)
  else $error("ck_derotate: first phase after acquisition is not the increment");

  property p_phase_within_pair;
    @(posedge clk) disable iff (!rst_n) ph_valid_q |-> ph_phase_q[1] == ph_phase_q[0] + ph_inc_q[1];
  endproperty
  assert property (p_phase_within_pair)
  else $error("ck_derotate: phase of sample 1 is not the phase of sample 0 plus its increment");

  property p_step_at_even_boundary;
    @(posedge clk) disable iff (!rst_n)
      ph_valid_q && !ph_first_q && ph_inc_q[0] != last_inc_q |-> ph_hit_q && !ph_odd_q;
  endproperty
  assert property (p_step_at_even_boundary)
  else $error("ck_derotate: increment changed away from a grid boundary");

  property p_step_at_odd_boundary;
    @(posedge clk) disable iff (!rst_n)
      ph_valid_q && ph_inc_q[1] != ph_inc_q[0] |-> ph_hit_q && ph_odd_q;
  endproperty
  assert property (p_step_at_odd_boundary)
  else $error("ck_derotate: increment changed inside a pair away from a grid boundary");

  property p_acq_pair_valid;
    @(posedge clk) disable iff (!rst_n) acq_q |-> smp_hist_q[ACQ_LATENCY];
  endproperty
  assert property (p_acq_pair_valid)
  else $error("ck_derotate: acquisition belongs to a cycle without a pair");

  property p_origin_outside_packet;
    @(posedge clk) disable iff (!rst_n) origin_hit |-> grid_q == GRID_IDLE;
  endproperty
  assert property (p_origin_outside_packet)
  else $error("ck_derotate: phase restarted while a packet grid runs");

  property p_landing_ahead;
    @(posedge clk) disable iff (!rst_n) |accept && grid_q == GRID_TRACK |-> accept_land > bound_k_q
        || accept_land == bound_k_q && !in_pair;
  endproperty
  assert property (p_landing_ahead)
  else $error("ck_derotate: correction arrived after the grid passed its landing window");

  property p_one_landing;
    @(posedge clk) disable iff (!rst_n)
      |accept |-> (accept != 2'b11 || corr_land_q[0] == corr_land_q[1])
        && (!(pend_valid_q || sum_valid_q) || accept_land == pend_win_q);
  endproperty
  assert property (p_one_landing)
  else $error("ck_derotate: corrections for two landing windows pending");

  property p_landing_settled;
    @(posedge clk) disable iff (!rst_n)
      grid_q == GRID_TRACK && in_pair && bound_k_q == pend_win_q && (pend_valid_q || sum_valid_q)
        |-> ready;
  endproperty
  assert property (p_landing_settled)
  else $error("ck_derotate: landing window reached before its correction settled");

  property p_step_only_at_landing;
    @(posedge clk) disable iff (!rst_n) hit |-> grid_q == GRID_TRACK && in_pair && bound_k_q == pend_win_q;
  endproperty
  assert property (p_step_only_at_landing)
  else $error("ck_derotate: increment stepped away from the landing window start");

  property p_slip_ahead;
    @(posedge clk) disable iff (!rst_n)
      slip_take |-> !slip_pend_q && (slip_win_q > bound_k_q || slip_win_q == bound_k_q && !step_bound);
  endproperty
  assert property (p_slip_ahead)
  else $error("ck_derotate: slip moves a boundary the grid has passed");

  property p_catch_up_bounded;
    @(posedge clk) disable iff (!rst_n) grid_q == GRID_CATCH |-> ##[1:9] grid_q != GRID_CATCH;
  endproperty
  assert property (p_catch_up_bounded)
  else $error("ck_derotate: grid catch-up did not finish");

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
  else $error("ck_derotate: context of the running packet changed");
`endif

endmodule
