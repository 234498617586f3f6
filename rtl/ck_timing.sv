// Fine timing

module ck_timing
  import ck_pkg::*;
#(
    parameter ck_cfg_t CFG         = CK_CFG_BUILD,
    parameter type     pair_t      = ck_derot_pair_t,
    parameter type     ctx_slots_t = ck_ctx_slots_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  ctx_slots_t                 ctx_slots,
    input  logic                       pkt,
    input  ck_long_coef_t              long_coef,
    input  logic                       fall_valid,
    input  logic          [SIDX_W-1:0] fall_sidx,
    input  logic          [PIDX_W-1:0] acq_origin,
    input  logic                       rot_valid,
    input  logic          [PIDX_W-1:0] rot_pidx,
    input  pair_t                      rot_data      [CFG.num_ant],
    input  logic                       search_abort,
    output logic                       dec_valid,
    output logic                       dec_ok,
    output logic          [       2:0] dec_reason,
    output logic          [SIDX_W-1:0] dec_start_sidx,
    output logic          [SIDX_W-1:0] dec_estimate,
    output logic          [SIDX_W-1:0] dec_theta1,
    output logic          [SIDX_W-1:0] dec_theta2,
    output logic          [SIDX_W-1:0] dec_p1
);

  localparam int unsigned NUM_ANT = CFG.num_ant;
  localparam int unsigned CORR_W = 18;
  localparam int unsigned FR_W = 12;
  localparam int unsigned POWER_W = 23;
  localparam int unsigned LAMBDA_W = 25;
  localparam int unsigned S_W = 31;
  localparam int unsigned NC_W = 7;
  localparam int unsigned FRAC_W = 8;
  localparam int unsigned PERIOD_W = 11;
  localparam int unsigned SEARCH_DELAY = 3;
  localparam int unsigned NEAR_SHIFT = 6;
  localparam int unsigned DOT_W = 2 * FR_W;
  localparam int unsigned POLARITY_W = DOT_W + 2;
  localparam int unsigned PEAK_W = LAMBDA_W + FRAC_W;
  localparam int unsigned PEAK_SPLIT = 13;
  localparam int unsigned PEAK_HIGH_W = PEAK_W - PEAK_SPLIT;
  localparam int unsigned PEAK_HIGH_PRODUCT_W = LAMBDA_W - PEAK_SPLIT + FRAC_W + 2;
  localparam int unsigned PEAK_LOW_PRODUCT_W = PEAK_SPLIT + FRAC_W + 2;
  localparam int unsigned CHECK_CYCLES = MUL_LATENCY + 3;
  localparam int unsigned CHECK_COUNT_W = $clog2(CHECK_CYCLES);
  localparam int unsigned FALL_LAG = 9;
  localparam logic [PIDX_W-1:0] CORR_SPAN = PIDX_W'(PAIRS_PER_SYMBOL);

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_SEARCH,
    STATE_CHECK
  } state_e;

  typedef enum logic [2:0] {
    REASON_OK       = 3'd0,
    REASON_LATE     = 3'd1,
    REASON_NO_PATH  = 3'd2,
    REASON_POLARITY = 3'd3,
    REASON_WEAK     = 3'd4
  } reason_e;

  // Rounded correlations of every antenna at one position, real part first
  typedef logic [NUM_ANT-1:0][1:0][FR_W-1:0] fr_set_t;

  ck_long_coef_t                                                      coef;
  state_e                                                             state;
  logic                                                               searching;
  logic                                                               searching_q;
  logic          [      CHECK_COUNT_W-1:0]                            check_count;
  logic          [               NC_W-1:0]                            nc;
  logic          [                    7:0]                            backoff;
  logic          [                    9:0]                            search_len;
  logic          [                    6:0]                            tol;
  logic          [             FRAC_W-1:0]                            peak_frac;
  logic          [           PERIOD_W-1:0]                            period;
  logic          [             SIDX_W-1:0]                            search_first;

  logic          [            NUM_ANT-1:0]                            corr_valid;
  logic          [            NUM_ANT-1:0][  PIDX_W-1:0]              corr_pidx;
  logic          [            NUM_ANT-1:0][         1:0][ CORR_W-1:0] corr_re;
  logic          [            NUM_ANT-1:0][         1:0][ CORR_W-1:0] corr_im;
  logic          [            NUM_ANT-1:0]                            power_valid;
  logic          [            NUM_ANT-1:0][  PIDX_W-1:0]              power_pidx;
  logic          [            NUM_ANT-1:0][         1:0][   FR_W-1:0] power_fr_re;
  logic          [            NUM_ANT-1:0][         1:0][   FR_W-1:0] power_fr_im;
  logic          [            NUM_ANT-1:0][         1:0][POWER_W-1:0] power;

  logic          [                    1:0][LAMBDA_W-1:0]              lambda_total;
  logic                                                               metric_valid;
  logic          [             PIDX_W-1:0]                            metric_pidx;
  logic          [                    1:0][LAMBDA_W-1:0]              metric_lambda;
  fr_set_t       [                    1:0]                            metric_fr;

  logic                                                               late;
  logic                                                               energy_valid;
  logic          [             PIDX_W-1:0]                            energy_pidx;
  logic          [                    1:0][     S_W-1:0]              energy_sum;
  logic          [                    1:0]                            energy_payload;

  logic                                                               ls1_energy_done;
  logic          [                S_W-1:0]                            ls1_energy_value;
  logic          [             SIDX_W-1:0]                            theta1;
  logic                                                               ls1_path_done;
  logic          [           LAMBDA_W-1:0]                            lambda1;
  logic          [             SIDX_W-1:0]                            p1;
  fr_set_t                                                            fr1;
  logic                                                               ls2_energy_done;
  logic          [                S_W-1:0]                            ls2_energy_value;
  logic          [             SIDX_W-1:0]                            theta2;
  logic                                                               check_done;
  logic          [           LAMBDA_W-1:0]                            lambda2;
  logic          [             SIDX_W-1:0]                            check_pos;
  fr_set_t                                                            fr2;
  logic                                                               ls1_energy_payload;
  logic                                                               ls2_energy_payload;

  logic signed   [              DOT_W-1:0]                            dot_re             [NUM_ANT];
  logic signed   [              DOT_W-1:0]                            dot_im             [NUM_ANT];
  logic signed   [         POLARITY_W-1:0]                            polarity_total;
  logic signed   [         POLARITY_W-1:0]                            polarity;
  logic signed   [PEAK_HIGH_PRODUCT_W-1:0]                            peak_high_product;
  logic signed   [ PEAK_LOW_PRODUCT_W-1:0]                            peak_low_product;
  logic          [        PEAK_HIGH_W-1:0]                            peak_needed_high;
  logic          [         PEAK_SPLIT-1:0]                            peak_needed_low;
  logic          [             PEAK_W-1:0]                            peak_found;
  logic                                                               peak_high_greater;
  logic                                                               peak_high_equal;
  logic                                                               peak_low_enough;
  logic          [             SIDX_W-1:0]                            spread;
  logic          [             SIDX_W-1:0]                            estimate;
  logic          [             SIDX_W-1:0]                            start;
  reason_e                                                            reason;
  logic          [           FALL_LAG-1:0]                            lag_valid;
  logic          [           FALL_LAG-1:0][  PIDX_W-1:0]              lag_pidx;
  logic                                                               fall_seen;
  logic          [             PIDX_W-1:0]                            fall_pair;
  logic          [             PIDX_W-1:0]                            open_gap;
  logic                                                               open_late;
  logic                                                               late_pair;
  logic                                                               opened_late;
  logic                                                               derived_need_arm;
  logic          [             PIDX_W-1:0]                            origin_gap;
  logic                                                               late_origin;

  assign searching = state != STATE_IDLE;

  // Open the running sum with the searches, whose window registers take a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      searching_q <= 1'b0;
    end else begin
      searching_q <= searching;
    end
  end

  // Keep the pairs of the last cycles
  // The pair that completed the plateau fall entered FALL_LAG cycles before fall_valid, the
  // detector's latency minus the derotator's, whatever the gaps in between.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_valid <= '0;
    end else begin
      lag_valid <= {lag_valid[FALL_LAG-2:0], rot_valid};
    end
  end

  always_ff @(posedge clk) begin
    lag_pidx <= {lag_pidx[FALL_LAG-2:0], rot_pidx};
  end

  // Compare the fall's pair with the pair that completes theta_s
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fall_seen <= 1'b0;
      fall_pair <= '0;
      late_pair <= 1'b0;
    end else begin
      fall_seen <= state == STATE_IDLE && fall_valid && !search_abort;
      if (state == STATE_IDLE && fall_valid && !search_abort) begin
        fall_pair <= lag_pidx[FALL_LAG-1];
      end
      if (fall_seen) begin
        late_pair <= open_late;
      end
    end
  end

  assign open_gap = fall_pair - (search_first[SIDX_W-1:1] + CORR_SPAN);
  assign open_late = !open_gap[PIDX_W-1] && open_gap != '0;

  // Expect the derived windows ahead of the stream while a search that opened in time runs
  // A late opening can find them passed already, and its decision then reports LATE.
  assign opened_late = fall_seen ? open_late : late_pair;
  assign derived_need_arm = searching && !opened_late;

  // Register the coefficients once for every antenna
  always_ff @(posedge clk) begin
    coef <= long_coef;
  end

  // Correlate and square per antenna
  for (genvar a = 0; a < NUM_ANT; a++) begin : g_antenna
    ck_timing_corr #(
        .pair_t(pair_t),
        .CORR_W(CORR_W)
    ) u_corr (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (rot_valid),
        .in_pidx  (rot_pidx),
        .in_data  (rot_data[a]),
        .coef     (coef),
        .out_valid(corr_valid[a]),
        .out_pidx (corr_pidx[a]),
        .out_re   (corr_re[a]),
        .out_im   (corr_im[a])
    );

    ck_timing_power #(
        .CORR_W (CORR_W),
        .FR_W   (FR_W),
        .POWER_W(POWER_W)
    ) u_power (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (corr_valid[a]),
        .in_pidx  (corr_pidx[a]),
        .in_re    (corr_re[a]),
        .in_im    (corr_im[a]),
        .out_valid(power_valid[a]),
        .out_pidx (power_pidx[a]),
        .out_fr_re(power_fr_re[a]),
        .out_fr_im(power_fr_im[a]),
        .out_power(power[a])
    );
  end

  // Sum the power over antennas
  always_comb begin
    for (int e = 0; e < 2; e++) begin
      lambda_total[e] = '0;
      for (int unsigned a = 0; a < NUM_ANT; a++) begin
        lambda_total[e] = lambda_total[e] + LAMBDA_W'(power[a][e]);
      end
    end
  end

  always_ff @(posedge clk) begin
    metric_pidx   <= power_pidx[0];
    metric_lambda <= lambda_total;
    for (int e = 0; e < 2; e++) begin
      for (int unsigned a = 0; a < NUM_ANT; a++) begin
        metric_fr[e][a][0] <= power_fr_re[a][e];
        metric_fr[e][a][1] <= power_fr_im[a][e];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      metric_valid <= 1'b0;
    end else begin
      metric_valid <= power_valid[0];
    end
  end

  // Sum lambda over the energy window
  ck_timing_sum #(
      .LAMBDA_W(LAMBDA_W),
      .S_W     (S_W),
      .NC_W    (NC_W)
  ) u_sum (
      .clk      (clk),
      .rst_n    (rst_n),
      .active   (searching_q),
      .first    (search_first),
      .nc       (nc),
      .in_valid (metric_valid),
      .in_pidx  (metric_pidx),
      .in_lambda(metric_lambda),
      .late     (late),
      .out_valid(energy_valid),
      .out_pidx (energy_pidx),
      .out_sum  (energy_sum)
  );

  assign energy_payload = '0;

  // Search LS1 for the energy window and the strongest path
  ck_timing_argmax #(
      .VALUE_W   (S_W),
      .payload_t (logic),
      .LAST_NEAR (1'b1),
      .NEAR_SHIFT(NEAR_SHIFT)
  ) u_ls1_energy (
      .clk         (clk),
      .rst_n       (rst_n),
      .arm         (searching),
      .need_arm    (1'b0),
      .first       (search_first),
      .count       (SIDX_W'(search_len)),
      .in_valid    (energy_valid),
      .in_pidx     (energy_pidx),
      .in_value    (energy_sum),
      .in_payload  (energy_payload),
      .done        (ls1_energy_done),
      .best_value  (ls1_energy_value),
      .best_pos    (theta1),
      .best_payload(ls1_energy_payload)
  );

  ck_timing_argmax #(
      .VALUE_W  (LAMBDA_W),
      .payload_t(fr_set_t)
  ) u_ls1_path (
      .clk         (clk),
      .rst_n       (rst_n),
      .arm         (searching),
      .need_arm    (1'b0),
      .first       (search_first),
      .count       (SIDX_W'(search_len)),
      .in_valid    (metric_valid),
      .in_pidx     (metric_pidx),
      .in_value    (metric_lambda),
      .in_payload  (metric_fr),
      .done        (ls1_path_done),
      .best_value  (lambda1),
      .best_pos    (p1),
      .best_payload(fr1)
  );

  // Search LS2 once theta1 is final
  ck_timing_argmax #(
      .VALUE_W     (S_W),
      .payload_t   (logic),
      .STREAM_DELAY(SEARCH_DELAY),
      .LAST_NEAR   (1'b1),
      .NEAR_SHIFT  (NEAR_SHIFT)
  ) u_ls2_energy (
      .clk         (clk),
      .rst_n       (rst_n),
      .arm         (searching && ls1_energy_done),
      .need_arm    (derived_need_arm),
      .first       (theta1 + SIDX_W'(period) - SIDX_W'(tol)),
      .count       (SIDX_W'({tol, 1'b1})),
      .in_valid    (energy_valid),
      .in_pidx     (energy_pidx),
      .in_value    (energy_sum),
      .in_payload  (energy_payload),
      .done        (ls2_energy_done),
      .best_value  (ls2_energy_value),
      .best_pos    (theta2),
      .best_payload(ls2_energy_payload)
  );

  // Take the path one period after p1 once p1 is final
  ck_timing_argmax #(
      .VALUE_W     (LAMBDA_W),
      .payload_t   (fr_set_t),
      .STREAM_DELAY(SEARCH_DELAY)
  ) u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .arm         (searching && ls1_path_done),
      .need_arm    (derived_need_arm),
      .first       (p1 + SIDX_W'(period)),
      .count       (SIDX_W'(1)),
      .in_valid    (metric_valid),
      .in_pidx     (metric_pidx),
      .in_value    (metric_lambda),
      .in_payload  (metric_fr),
      .done        (check_done),
      .best_value  (lambda2),
      .best_pos    (check_pos),
      .best_payload(fr2)
  );

  // Correlate the two paths for the polarity check
  for (genvar a = 0; a < NUM_ANT; a++) begin : g_polarity
    ck_mul #(
        .A_W(FR_W),
        .B_W(FR_W)
    ) u_dot_re (
        .clk(clk),
        .a  ($signed(fr2[a][0])),
        .b  ($signed(fr1[a][0])),
        .p  (dot_re[a])
    );

    ck_mul #(
        .A_W(FR_W),
        .B_W(FR_W)
    ) u_dot_im (
        .clk(clk),
        .a  ($signed(fr2[a][1])),
        .b  ($signed(fr1[a][1])),
        .p  (dot_im[a])
    );
  end

  always_comb begin
    polarity_total = '0;
    for (int unsigned a = 0; a < NUM_ANT; a++) begin
      polarity_total = polarity_total + POLARITY_W'($signed(dot_re[a])) +
          POLARITY_W'($signed(dot_im[a]));
    end
  end

  always_ff @(posedge clk) begin
    polarity <= polarity_total;
  end

  // Scale lambda1 by the peak fraction in two parts
  // Splitting lambda1 keeps every add of the comparison within 21 bits.
  ck_mul #(
      .A_W(LAMBDA_W - PEAK_SPLIT + 1),
      .B_W(FRAC_W + 1)
  ) u_peak_high (
      .clk(clk),
      .a  ($signed({1'b0, lambda1[LAMBDA_W-1:PEAK_SPLIT]})),
      .b  ($signed({1'b0, peak_frac})),
      .p  (peak_high_product)
  );

  ck_mul #(
      .A_W(PEAK_SPLIT + 1),
      .B_W(FRAC_W + 1)
  ) u_peak_low (
      .clk(clk),
      .a  ($signed({1'b0, lambda1[PEAK_SPLIT-1:0]})),
      .b  ($signed({1'b0, peak_frac})),
      .p  (peak_low_product)
  );

  // Align the parts on the split
  assign peak_found = {lambda2, FRAC_W'(0)};

  always_ff @(posedge clk) begin
    peak_needed_high <= PEAK_HIGH_W'($unsigned(
        peak_high_product
    )) + PEAK_HIGH_W'(peak_low_product[PEAK_LOW_PRODUCT_W-1:PEAK_SPLIT]);
    peak_needed_low <= peak_low_product[PEAK_SPLIT-1:0];
  end

  // Compare 256 lambda2 with the scaled lambda1
  always_ff @(posedge clk) begin
    peak_high_greater <= peak_found[PEAK_W-1:PEAK_SPLIT] > peak_needed_high;
    peak_high_equal   <= peak_found[PEAK_W-1:PEAK_SPLIT] == peak_needed_high;
    peak_low_enough   <= peak_found[PEAK_SPLIT-1:0] >= peak_needed_low;
  end

  // Average the two window starts and back off
  always_ff @(posedge clk) begin
    spread <= theta2 - theta1 - SIDX_W'(period);
    estimate <= theta1 + {spread[SIDX_W-1], spread[SIDX_W-1:1]};
    start <= estimate - SIDX_W'(backoff);
  end

  // Compare the window's first pair with the acquisition origin
  always_ff @(posedge clk) begin
    origin_gap <= start[SIDX_W-1:1] - acq_origin;
  end

  assign late_origin = origin_gap[PIDX_W-1];

  // Rank the checks
  always_comb begin
    if (late_pair || late_origin) begin
      reason = REASON_LATE;
    end else if (lambda1 == '0 || ls2_energy_value == '0) begin
      reason = REASON_NO_PATH;
    end else if (!polarity[POLARITY_W-1]) begin
      reason = REASON_POLARITY;
    end else if (!(peak_high_greater || (peak_high_equal && peak_low_enough))) begin
      reason = REASON_WEAK;
    end else begin
      reason = REASON_OK;
    end
  end

  // Sequence the search
  // The check state lasts until the peak comparison, the slowest check, has settled.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
      check_count <= '0;
      dec_valid <= 1'b0;
    end else begin
      dec_valid <= 1'b0;
      if (search_abort) begin
        state <= STATE_IDLE;
      end else begin
        case (state)
          STATE_IDLE: begin
            if (fall_valid) begin
              state <= STATE_SEARCH;
            end
          end
          STATE_SEARCH: begin
            check_count <= '0;
            if (ls1_energy_done && ls1_path_done && ls2_energy_done && check_done) begin
              state <= STATE_CHECK;
            end
          end
          STATE_CHECK: begin
            check_count <= check_count + 1'b1;
            if (check_count == CHECK_COUNT_W'(CHECK_CYCLES - 1)) begin
              state <= STATE_IDLE;
              dec_valid <= 1'b1;
            end
          end
          default: begin
            state <= STATE_IDLE;
          end
        endcase
      end
    end
  end

  // Take the settings at the plateau fall
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nc <= '0;
      backoff <= '0;
      search_len <= '0;
      tol <= '0;
      peak_frac <= '0;
      period <= '0;
      search_first <= '0;
    end else if (state == STATE_IDLE && fall_valid && !search_abort) begin
      nc <= ctx_slots[pkt].timing.nc;
      backoff <= ctx_slots[pkt].timing.backoff;
      search_len <= ctx_slots[pkt].timing.search_len;
      tol <= ctx_slots[pkt].timing.tol;
      peak_frac <= ctx_slots[pkt].timing.ls2_peak_frac;
      period <= symbol_period(ctx_slots[pkt].cp_long);
      search_first <= fall_sidx + $unsigned(SIDX_W'(ctx_slots[pkt].timing.search_offset));
    end
  end

  // Hold the decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_ok <= 1'b0;
      dec_reason <= '0;
      dec_start_sidx <= '0;
      dec_estimate <= '0;
      dec_theta1 <= '0;
      dec_theta2 <= '0;
      dec_p1 <= '0;
    end else if (state == STATE_CHECK && check_count == CHECK_COUNT_W'(CHECK_CYCLES - 1)) begin
      dec_ok <= reason == REASON_OK;
      dec_reason <= reason;
      dec_start_sidx <= start;
      dec_estimate <= estimate;
      dec_theta1 <= theta1;
      dec_theta2 <= theta2;
      dec_p1 <= p1;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic                seen_pair;
  logic [  PIDX_W-1:0] last_pidx;
  logic [PERIOD_W-1:0] open_period;
  logic [  PIDX_W-1:0] origin_last;
  logic [  PIDX_W-1:0] compared_origin;
  logic [  PIDX_W-1:0] decided_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_pair <= 1'b0;
    end else if (rot_valid) begin
      seen_pair <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rot_valid) begin
      last_pidx <= rot_pidx;
    end
  end

  assign open_period = symbol_period(ctx_slots[pkt].cp_long);

  // Keep the origin and the compare that the decision used
  always_ff @(posedge clk) begin
    origin_last <= acq_origin;
    compared_origin <= origin_last;
    decided_gap <= origin_gap;
  end

  a_pidx_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      rot_valid && seen_pair |-> rot_pidx == last_pidx + 1'b1)
  else $error("ck_timing: pair index did not advance by one");

  a_open_settings :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == STATE_IDLE && fall_valid && !search_abort
      |-> ctx_slots[pkt].timing.nc != '0 && ctx_slots[pkt].timing.nc <= 7'd64
       && ctx_slots[pkt].timing.tol <= 7'd64
       && PERIOD_W'(ctx_slots[pkt].timing.search_len) + PERIOD_W'(ctx_slots[pkt].timing.nc)
          + PERIOD_W'({ctx_slots[pkt].timing.tol, 1'b0}) <= open_period)
  else $error("ck_timing: settings break the search bounds");

  for (genvar a = 1; a < NUM_ANT; a++) begin : g_antenna_check
    a_antennas_aligned :
    assert property (@(posedge clk) disable iff (!rst_n)
        power_valid[a] == power_valid[0] && (!power_valid[0] || power_pidx[a] == power_pidx[0]))
    else $error("ck_timing: antenna pipelines out of step");
  end

  a_theta1_final :
  assert property (@(posedge clk) disable iff (!rst_n)
      ls2_energy_done |-> ls1_energy_done && ls1_path_done)
  else $error("ck_timing: LS2 search ended before LS1");

  a_decision_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid |=> !dec_valid)
  else $error("ck_timing: decision strobe longer than one cycle");

  a_decision_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid |-> dec_ok == (dec_reason == REASON_OK))
  else $error("ck_timing: decision flag and reason disagree");

  a_energy_above_path :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == STATE_CHECK |-> ls1_energy_value >= S_W'(lambda1))
  else $error("ck_timing: S(theta1) below lambda(p1), which S(p1) contains");

  a_energy_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == STATE_CHECK |-> !ls1_energy_payload && !ls2_energy_payload)
  else $error("ck_timing: energy search carried a payload it was not given");

  a_peak_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == STATE_CHECK
      |-> peak_high_product[PEAK_HIGH_PRODUCT_W-1:PEAK_HIGH_W] == '0
       && peak_low_product[PEAK_LOW_PRODUCT_W-1:PEAK_SPLIT+FRAC_W] == '0)
  else $error("ck_timing: scaled lambda1 wider than the comparison");

  a_fall_pair_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == STATE_IDLE && fall_valid && !search_abort |-> lag_valid[FALL_LAG-1])
  else $error("ck_timing: no pair entered where the plateau fall completed");

  a_opening_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) state == STATE_CHECK && !late_pair |-> !late)
  else $error("ck_timing: the running sum missed lambda(theta_s) of a search that was not late");

  a_origin_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid |-> decided_gap == dec_start_sidx[SIDX_W-1:1] - compared_origin)
  else $error("ck_timing: origin compare not taken on the decision's window start");

  a_check_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == STATE_CHECK |-> check_pos == p1 + SIDX_W'(period))
  else $error("ck_timing: check path not one period after p1");
`endif

endmodule
