// Packet detector and coarse sync

module ck_detect
  import ck_pkg::*;
  import ck_detect_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_BUILD,
    parameter type par_t = ck_det_par_t
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          smp_valid,
    input  logic            [ PIDX_W-1:0] smp_pidx,
    input  ck_sample_pair_t               smp_data  [CFG.num_ant],
    input  logic                          arm,
    input  logic                          rearm,
    input  logic            [ PIDX_W-1:0] rearm_pidx,
    input  par_t                          par,
    input  ck_short_coef_t                short_coef,
    output logic                          agc_freeze,
    output logic            [ SIDX_W-1:0] trig_sidx,
    output logic                          false_trig,
    output logic                          acq_valid,
    output logic signed     [ANGLE_W-1:0] acq_angle,
    output logic signed     [  NCO_W-1:0] acq_incr,
    output logic                          fall_valid,
    output logic            [ SIDX_W-1:0] fall_sidx
);

  localparam int unsigned NUM_ANT = CFG.num_ant;
  localparam int unsigned RUN_W = 8;
  localparam int unsigned SINCE_W = 12;
  localparam int unsigned PAIR_SUM_W = DET_TERM_W + 1;
  localparam int unsigned CORDIC_LATENCY = DET_CORDIC_ITER + CORDIC_EXTRA_LATENCY;

  // Cycles after the pair was presented on smp_*
  localparam int unsigned CTRL_STAGE = DET_DECISION_STAGE;
  localparam int unsigned TERM_STAGE = CTRL_STAGE + 2;
  localparam int unsigned SUM_STAGE = TERM_STAGE + 1;
  localparam int unsigned ACC_STAGE = SUM_STAGE + 2;
  localparam int unsigned ACC_LO_W = DET_ACC_W / 2;
  localparam int unsigned ACC_HI_W = DET_ACC_W - ACC_LO_W;
  localparam int unsigned ANGLE_STAGE = ACC_STAGE + CORDIC_LATENCY;
  localparam int unsigned EVENT_LATENCY = CTRL_STAGE + 2;
  localparam int unsigned ACQ_LATENCY = ANGLE_STAGE + 1;

  // Input stage and history
  logic in_valid_q;
  logic [PIDX_W-1:0] in_pidx_q;
  ck_sample_pair_t in_data_q[NUM_ANT];
  ck_sample_t history_q[NUM_ANT][DET_LAG];
  det_triple_t in_triple_q[NUM_ANT][2];
  det_triple_t triple_q[NUM_ANT][DET_LAG];
  det_triple_t window_triple[NUM_ANT][DET_LAG+2];
  ck_sample_pair_t lag_pair[NUM_ANT];
  ck_sample_t window[NUM_ANT][DET_LAG+2];
  par_t par_q;

  // Decisions from the two paths
  logic [DET_RW_W-1:0] window_energy[2];
  logic plat_valid;
  logic [1:0] plat;
  logic [1:0] conf;
  logic signed [DET_P_W-1:0] plat_p_re[2];
  logic signed [DET_P_W-1:0] plat_p_im[2];
  logic [DET_SHIFT_W-1:0] plat_shift[2];
  logic [PIDX_W-1:0] pidx_pipe_q[CTRL_STAGE-1];
  logic [CTRL_STAGE-1:0] arm_pipe_q;
  logic [CTRL_STAGE-1:0] rearm_pipe_q;

  // Control
  logic [1:0] trigger;
  logic [1:0] abandon;
  logic [1:0] add;
  logic [1:0] acc_end;
  logic [1:0] fall;
  logic [DET_SHIFT_W-1:0] ctrl_shift[2];
  logic [SIDX_W-1:0] fall_start;
  logic ctrl_idle;
  logic arm_now;
  logic rearm_now;
  logic [PIDX_W-1:0] resume_pidx_q;
  logic [PIDX_W-1:0] resume_lead;
  logic resume_reached;
  logic rearm_wait_q;
  logic rearm_take;
  logic trigger_q;
  logic trigger_second_q;
  logic abandon_q;
  logic fall_q;
  logic freeze_out_q;
  logic false_out_q;
  logic fall_out_q;
  logic [PIDX_W-1:0] event_pidx_q;
  logic [RUN_W-1:0] hold_setting;
  logic [SINCE_W-1:0] length_setting;

  // Accumulation
  logic [1:0] include_q;
  logic [1:0] take;
  logic clear_q;
  logic [ACC_STAGE-1:CTRL_STAGE+1] end_q;
  logic signed [DET_P_W-1:0] acc_p_re_q[2];
  logic signed [DET_P_W-1:0] acc_p_im_q[2];
  logic [DET_SHIFT_W-1:0] acc_shift_q[2];
  logic signed [DET_TERM_W-1:0] term_re_q[2];
  logic signed [DET_TERM_W-1:0] term_im_q[2];
  logic clear_d_q;
  logic signed [PAIR_SUM_W-1:0] pair_re_q;
  logic signed [PAIR_SUM_W-1:0] pair_im_q;
  logic clear_d2_q;
  logic signed [DET_ACC_W-1:0] pair_wide[2];
  logic [ACC_LO_W-1:0] acc_lo_q[2];
  logic [ACC_LO_W-1:0] acc_lo_d_q[2];
  logic acc_carry_q[2];
  logic [ACC_HI_W-1:0] pair_hi_q[2];
  logic [ACC_HI_W-1:0] acc_hi_q[2];
  logic signed [DET_ACC_W-1:0] acc_total[2];
  logic clear_d3_q;
  logic [ANGLE_STAGE:ACC_STAGE] angle_valid_q;
  logic acq_out_q;
  logic signed [ANGLE_W-1:0] angle;
  logic signed [DET_CORDIC_IN_W+1:0] magnitude;

  // Shift right and saturate one accumulation term
  function automatic logic signed [DET_TERM_W-1:0] acc_term(input logic signed [DET_P_W-1:0] value,
                                                            input logic [DET_SHIFT_W-1:0] shift);
    logic signed [DET_P_W-1:0] shifted;
    shifted = value >>> shift;
    if (shifted > DET_P_W'(2 ** (DET_TERM_W - 1) - 1)) begin
      return DET_TERM_W'(2 ** (DET_TERM_W - 1) - 1);
    end
    if (shifted < -DET_P_W'(2 ** (DET_TERM_W - 1))) begin
      return DET_TERM_W'(-(2 ** (DET_TERM_W - 1)));
    end
    return DET_TERM_W'(shifted);
  endfunction

  // Three times a sample component
  function automatic logic signed [DET_TRIPLE_W-1:0] triple(input logic signed [SAMPLE_W-1:0] x);
    return DET_TRIPLE_W'(x) + (DET_TRIPLE_W'(x) <<< 1);
  endfunction

  // Register the input pair and the settings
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
    par_q <= par;
  end

  // Triple every incoming sample for the confirm correlator
  always_ff @(posedge clk) begin
    for (int unsigned a = 0; a < NUM_ANT; a++) begin
      for (int unsigned j = 0; j < 2; j++) begin
        in_triple_q[a][j].re <= triple(smp_data[a][j].re);
        in_triple_q[a][j].im <= triple(smp_data[a][j].im);
      end
    end
  end

  // Keep the last 64 samples of every antenna
  // The history is reset because the running sums must start from an empty window.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '{default: '0};
      triple_q  <= '{default: '0};
    end else if (in_valid_q) begin
      for (int unsigned a = 0; a < NUM_ANT; a++) begin
        for (int unsigned i = 0; i + 2 < DET_LAG; i++) begin
          history_q[a][i] <= history_q[a][i+2];
          triple_q[a][i]  <= triple_q[a][i+2];
        end
        history_q[a][DET_LAG-2] <= in_data_q[a][0];
        history_q[a][DET_LAG-1] <= in_data_q[a][1];
        triple_q[a][DET_LAG-2]  <= in_triple_q[a][0];
        triple_q[a][DET_LAG-1]  <= in_triple_q[a][1];
      end
    end
  end

  for (genvar a = 0; a < NUM_ANT; a++) begin : g_window
    assign lag_pair[a][0] = history_q[a][0];
    assign lag_pair[a][1] = history_q[a][1];
    for (genvar i = 0; i < DET_LAG; i++) begin : g_history
      assign window[a][i] = history_q[a][i];
      assign window_triple[a][i] = triple_q[a][i];
    end
    assign window[a][DET_LAG] = in_data_q[a][0];
    assign window[a][DET_LAG+1] = in_data_q[a][1];
    assign window_triple[a][DET_LAG] = in_triple_q[a][0];
    assign window_triple[a][DET_LAG+1] = in_triple_q[a][1];
  end

  // Correlate at lag 64 and decide the plateau
  ck_detect_plateau #(
      .CFG(CFG)
  ) u_plateau (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid_q),
      .in_data      (in_data_q),
      .in_lag       (lag_pair),
      .plateau_frac (par_q.plateau_frac),
      .window_energy(window_energy),
      .plat_valid   (plat_valid),
      .plat         (plat),
      .plat_p_re    (plat_p_re),
      .plat_p_im    (plat_p_im),
      .plat_shift   (plat_shift)
  );

  // Correlate against the short sequence
  ck_detect_confirm #(
      .CFG(CFG)
  ) u_confirm (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid_q),
      .window       (window),
      .window_triple(window_triple),
      .window_energy(window_energy),
      .short_coef   (short_coef),
      .confirm_frac (par_q.confirm_frac),
      .conf         (conf)
  );

  // Delay the pair index, arm and rearm to the control stage
  always_ff @(posedge clk) begin
    pidx_pipe_q[0] <= in_pidx_q;
    for (int unsigned i = 1; i < CTRL_STAGE - 1; i++) begin
      pidx_pipe_q[i] <= pidx_pipe_q[i-1];
    end
  end

  // Empty both delay lines whenever arm is low
  // A pair taken before a cycle with arm low must raise no event, so its arm bit goes with the rest.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_pipe_q   <= '0;
      rearm_pipe_q <= '0;
    end else if (!arm) begin
      arm_pipe_q   <= '0;
      rearm_pipe_q <= '0;
    end else begin
      arm_pipe_q   <= {arm_pipe_q[CTRL_STAGE-2:0], 1'b1};
      rearm_pipe_q <= {rearm_pipe_q[CTRL_STAGE-2:0], rearm};
    end
  end

  assign arm_now   = arm && arm_pipe_q[CTRL_STAGE-1];
  assign rearm_now = rearm_pipe_q[CTRL_STAGE-1];

  // Hold the resume pair of the oldest rearm in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resume_pidx_q <= '0;
    end else if (arm && rearm && !(|rearm_pipe_q) && !rearm_wait_q) begin
      resume_pidx_q <= rearm_pidx;
    end
  end

  // Take a rearm only at a pair that has reached the resume pair
  // The rearm arrives early when input gaps shortened the path, and waits for its pair.
  assign resume_lead = pidx_pipe_q[CTRL_STAGE-2] - resume_pidx_q;
  assign resume_reached = plat_valid && !resume_lead[PIDX_W-1];
  assign rearm_take = (rearm_now || rearm_wait_q) && resume_reached;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rearm_wait_q <= 1'b0;
    end else begin
      rearm_wait_q <= arm_now && (rearm_now || rearm_wait_q) && !resume_reached;
    end
  end

  // Raise zero hold and length to one
  assign hold_setting   = par_q.plateau_hold == '0 ? RUN_W'(1) : par_q.plateau_hold;
  assign length_setting = par_q.acc_len == '0 ? SINCE_W'(1) : SINCE_W'(par_q.acc_len);

  // Run the control over both samples of the pair
  ck_detect_ctrl #(
      .RUN_W  (RUN_W),
      .COUNT_W(SINCE_W)
  ) u_ctrl (
      .clk       (clk),
      .rst_n     (rst_n),
      .pair_valid(plat_valid),
      .plat      (plat),
      .conf      (conf),
      .shift     (plat_shift),
      .pidx      (pidx_pipe_q[CTRL_STAGE-2]),
      .arm_now   (arm_now),
      .rearm_now (rearm_take),
      .hold      (hold_setting),
      .length    (length_setting),
      .timeout   (par_q.fall_timeout),
      .trigger   (trigger),
      .abandon   (abandon),
      .add       (add),
      .acc_end   (acc_end),
      .fall      (fall),
      .acc_shift (ctrl_shift),
      .fall_start(fall_start),
      .idle      (ctrl_idle)
  );

  // Register the events twice, dropping them whenever arm is low
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trigger_q <= 1'b0;
      trigger_second_q <= 1'b0;
      abandon_q <= 1'b0;
      fall_q <= 1'b0;
      freeze_out_q <= 1'b0;
      false_out_q <= 1'b0;
      fall_out_q <= 1'b0;
      trig_sidx <= '0;
      fall_sidx <= '0;
    end else begin
      trigger_q <= |trigger;
      trigger_second_q <= trigger[1];
      abandon_q <= |abandon;
      fall_q <= |fall;
      freeze_out_q <= trigger_q && arm;
      false_out_q <= abandon_q && arm;
      fall_out_q <= fall_q && arm;
      if (trigger_q) begin
        trig_sidx <= {event_pidx_q, trigger_second_q};
      end
      if (fall_q) begin
        fall_sidx <= fall_start;
      end
    end
  end

  // Silence the strobes in a cycle with arm low
  // The gate sits after the registers because arm can fall in the very cycle a strobe leaves.
  assign agc_freeze = freeze_out_q && arm;
  assign false_trig = false_out_q && arm;
  assign fall_valid = fall_out_q && arm;

  always_ff @(posedge clk) begin
    event_pidx_q <= pidx_pipe_q[CTRL_STAGE-2];
  end

  // Collect the accumulation terms
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      include_q <= '0;
      clear_q <= 1'b0;
      end_q <= '0;
      clear_d_q <= 1'b0;
      clear_d2_q <= 1'b0;
      clear_d3_q <= 1'b0;
    end else begin
      include_q <= add;
      clear_q <= |trigger;
      end_q <= {end_q[ACC_STAGE-2:CTRL_STAGE+1], |acc_end};
      clear_d_q <= clear_q;
      clear_d2_q <= clear_d_q;
      clear_d3_q <= clear_d2_q;
      if (!arm_now) begin
        end_q <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    acc_p_re_q  <= plat_p_re;
    acc_p_im_q  <= plat_p_im;
    acc_shift_q <= ctrl_shift;
  end

  // Drop the first sample's term ahead of a trigger on the second
  // The clear acts on the whole pair, so a term that closed an unconfirmed accumulation in the
  // same pair would otherwise open the next sum.
  assign take = {include_q[1], include_q[0] && !trigger_second_q};

  // Shift, saturate and mask the terms
  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < 2; j++) begin
      term_re_q[j] <= take[j] ? acc_term(acc_p_re_q[j], acc_shift_q[j]) : DET_TERM_W'(0);
      term_im_q[j] <= take[j] ? acc_term(acc_p_im_q[j], acc_shift_q[j]) : DET_TERM_W'(0);
    end
  end

  always_ff @(posedge clk) begin
    pair_re_q <= PAIR_SUM_W'(term_re_q[0]) + PAIR_SUM_W'(term_re_q[1]);
    pair_im_q <= PAIR_SUM_W'(term_im_q[0]) + PAIR_SUM_W'(term_im_q[1]);
  end

  // Accumulate the correlation in two halves, the upper half one cycle behind
  assign pair_wide[0] = DET_ACC_W'(pair_re_q);
  assign pair_wide[1] = DET_ACC_W'(pair_im_q);

  for (genvar c = 0; c < 2; c++) begin : g_acc
    logic [ACC_LO_W:0] lo_next;

    assign lo_next = {1'b0, clear_d2_q ? '0 : acc_lo_q[c]} + {1'b0, pair_wide[c][ACC_LO_W-1:0]};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        acc_lo_q[c] <= '0;
        acc_carry_q[c] <= 1'b0;
        acc_hi_q[c] <= '0;
      end else begin
        acc_lo_q[c] <= lo_next[ACC_LO_W-1:0];
        acc_carry_q[c] <= lo_next[ACC_LO_W];
        acc_hi_q[c] <= (clear_d3_q ? '0 : acc_hi_q[c]) + pair_hi_q[c] + ACC_HI_W'(acc_carry_q[c]);
      end
    end

    always_ff @(posedge clk) begin
      pair_hi_q[c]  <= pair_wide[c][DET_ACC_W-1:ACC_LO_W];
      acc_lo_d_q[c] <= acc_lo_q[c];
    end

    assign acc_total[c] = $signed({acc_hi_q[c], acc_lo_d_q[c]});
  end

  // Take the angle of the sum
  ck_cordic_vec #(
      .IN_W(DET_CORDIC_IN_W),
      .ITER(DET_CORDIC_ITER)
  ) u_cordic (
      .clk      (clk),
      .in_x     (DET_CORDIC_IN_W'(acc_total[0] >>> DET_CORDIC_SHIFT)),
      .in_y     (DET_CORDIC_IN_W'(acc_total[1] >>> DET_CORDIC_SHIFT)),
      .out_angle(angle),
      .out_mag  (magnitude)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle_valid_q <= '0;
    end else if (!arm_now) begin
      angle_valid_q <= '0;
    end else begin
      angle_valid_q <= {angle_valid_q[ANGLE_STAGE-1:ACC_STAGE], end_q[ACC_STAGE-1]};
    end
  end

  // Turn the angle into the derotation step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_out_q <= 1'b0;
    end else begin
      acq_out_q <= angle_valid_q[ANGLE_STAGE] && arm_now;
    end
  end

  assign acq_valid = acq_out_q && arm;

  always_ff @(posedge clk) begin
    acq_angle <= angle;
    acq_incr  <= -(NCO_W'(angle) <<< DET_INCR_SHIFT);
  end

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned ARMED_W = $clog2(ACQ_LATENCY + 1);

  // Count the cycles since arm was last low
  logic [ARMED_W-1:0] armed_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_cycles_q <= '0;
    end else if (!arm) begin
      armed_cycles_q <= '0;
    end else if (armed_cycles_q != ARMED_W'(ACQ_LATENCY)) begin
      armed_cycles_q <= armed_cycles_q + 1'b1;
    end
  end

  property p_silent_while_disarmed;
    @(posedge clk) disable iff (!rst_n)
      !arm |-> !agc_freeze && !false_trig && !fall_valid && !acq_valid;
  endproperty
  assert property (p_silent_while_disarmed)
  else $error("ck_detect: event while arm is low");

  property p_no_strobe_before_disarm;
    @(posedge clk) disable iff (!rst_n)
      agc_freeze || false_trig || fall_valid |-> armed_cycles_q >= ARMED_W'(EVENT_LATENCY);
  endproperty
  assert property (p_no_strobe_before_disarm)
  else $error("ck_detect: strobe of a pair taken before arm was low");

  property p_no_estimate_before_disarm;
    @(posedge clk) disable iff (!rst_n) acq_valid |-> armed_cycles_q >= ARMED_W'(ACQ_LATENCY);
  endproperty
  assert property (p_no_estimate_before_disarm)
  else $error("ck_detect: estimate of a pair taken before arm was low");

  property p_no_events_idle;
    @(posedge clk) disable iff (!rst_n) ctrl_idle && !arm_now |-> ##2 !agc_freeze && !fall_valid;
  endproperty
  assert property (p_no_events_idle)
  else $error("ck_detect: event while idle");

  property p_no_pair_before_resume;
    @(posedge clk) disable iff (!rst_n)
      (rearm_now || rearm_wait_q) && plat_valid && resume_lead[PIDX_W-1]
      |-> !rearm_take && trigger == '0 && add == '0 && fall == '0;
  endproperty
  assert property (p_no_pair_before_resume)
  else $error("ck_detect: pair before the resume pair taken after rearm");

  property p_cordic_magnitude_positive;
    @(posedge clk) disable iff (!rst_n) angle_valid_q[ANGLE_STAGE] |-> !magnitude[DET_CORDIC_IN_W+1];
  endproperty
  assert property (p_cordic_magnitude_positive)
  else $error("ck_detect: negative CORDIC magnitude");

`endif

endmodule
