// Pilot tracker

module ck_pilot_track
  import ck_pkg::*;
#(
    parameter ck_cfg_t CFG    = CK_CFG_BUILD,
    parameter type     corr_t = ck_nco_corr_t,
    parameter type     slip_t = ck_slip_req_t
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  ck_ctx_slots_t                     ctx_slots,
    input  ck_pilot_table_t                   pilot_table,
    input  logic                              pil_valid,
    input  logic            [PILOT_IDX_W-1:0] pil_index,
    input  ck_bin_t                           pil_data        [CFG.num_ant],
    input  ck_tag_t                           pil_tag,
    input  logic                              pilh_valid,
    input  logic            [PILOT_IDX_W-1:0] pilh_index,
    input  ck_chan_t                          pilh_data       [CFG.num_ant],
    input  logic                              chest_corr_valid,
    input  corr_t                             chest_corr,
    output logic                              trk_valid,
    output ck_tag_t                           trk_tag,
    output logic            [    ANGLE_W-1:0] trk_phase,
    output logic signed     [    SLOPE_W-1:0] trk_slope,
    output logic                              corr_valid,
    output corr_t                             corr,
    output logic                              slip_valid,
    output slip_t                             slip,
    output logic                              norm_ready
);

  localparam int unsigned NUM_ANT = CFG.num_ant;
  localparam int unsigned FRONT_LATENCY = 29;
  localparam int unsigned CENTRED_W = 14;
  localparam int unsigned SUM_K_W = 13;
  localparam int unsigned INV_W = 18;
  localparam int unsigned INV_SHIFT_W = 5;
  localparam int unsigned STATE_W = 32;
  localparam int unsigned DELTA_W = 22;
  localparam int unsigned SE_W = 18;
  localparam int unsigned SKE_W = 31;
  localparam int unsigned STEP_W = 5;
  localparam int unsigned GAIN_W = 4;

  // Fixed-point limits
  localparam logic signed [STATE_W-1:0] SLIP_LIMIT = 1 << 28;
  localparam logic signed [STATE_W-1:0] SLIP_STEP = 1 << 29;
  localparam logic signed [STATE_W-1:0] DELTA_HIGH = (1 << (DELTA_W - 1)) - 1;
  localparam logic signed [STATE_W-1:0] DELTA_LOW = -(1 << (DELTA_W - 1));

  // Steps of the symbol sequence
  localparam logic [STEP_W-1:0] INIT_LOAD = STEP_W'(4);
  localparam logic [STEP_W-1:0] PREDICT_DONE = STEP_W'(4);
  localparam logic [STEP_W-1:0] FIT_STATE = STEP_W'(11);
  localparam logic [STEP_W-1:0] FIT_OUTPUT = STEP_W'(12);
  localparam logic [STEP_W-1:0] FIT_ISSUE = STEP_W'(16);
  localparam logic [STEP_W-1:0] FIT_FLIGHT = STEP_W'(20);

  typedef enum logic [2:0] {
    TRK_IDLE     = 3'd0,
    TRK_INIT     = 3'd1,
    TRK_PREDICT  = 3'd2,
    TRK_RESIDUAL = 3'd3,
    TRK_FIT      = 3'd4
  } trk_state_e;

  typedef struct packed {
    logic                   valid;
    logic                   bank;
    logic [PILOT_IDX_W-1:0] position;
    logic [PILOT_IDX_W-1:0] index;
  } front_side_t;

  // Released pilots
  logic held_valid;
  ck_tag_t held_tag;
  logic [PILOT_IDX_W-1:0] held_index;
  ck_bin_t held_data[NUM_ANT];
  ck_chan_t held_chan[NUM_ANT];
  ck_ctx_t held_ctx;

  // Angle front end
  logic data_pilot;
  logic [PILOT_IDX_W-1:0] in_count_q;
  logic in_bank_q;
  front_side_t front_q[1:FRONT_LATENCY];
  logic signed [ANGLE_W-1:0] front_angle;
  logic signed [ANGLE_W-1:0] store_angle_q[2][NUM_PILOTS];
  logic [PILOT_IDX_W-1:0] store_index_q[2][NUM_PILOTS];
  logic [NUM_PILOTS-1:0] store_valid_q[2];
  logic queued_q[2];
  ck_tag_t queue_tag_q[2];

  // Normalizer
  logic signed [CENTRED_W-1:0] centred[NUM_PILOTS];
  logic signed [SUM_K_W-1:0] sum_k;
  logic [INV_W-1:0] inv;
  logic [INV_SHIFT_W-1:0] inv_shift;

  // Symbol sequence
  trk_state_e state_q;
  logic [STEP_W-1:0] step_q;
  logic proc_bank_q;
  ck_tag_t proc_tag_q;
  ck_ctx_t proc_ctx;
  logic cp_long_q;
  logic [GAIN_W-1:0] phase_gain_q;
  logic [GAIN_W-1:0] freq_gain_q;
  logic [GAIN_W-1:0] slope_gain_q;
  logic [GAIN_W-1:0] rate_gain_q;
  logic nco_en_q;
  logic slip_en_q;

  // Filter state and corrections in flight
  logic [STATE_W-1:0] phase_q;
  logic signed [STATE_W-1:0] freq_q;
  logic signed [STATE_W-1:0] slope_q;
  logic signed [STATE_W-1:0] rate_q;
  logic corr_pending_q;
  logic [VER_W-1:0] corr_ver_q;
  logic signed [STATE_W-1:0] corr_fc_q;
  logic signed [STATE_W-1:0] corr_off_q;
  logic slip_pending_q;
  logic signed [STATE_W-1:0] slip_step_q;
  logic signed [DELTA_W-1:0] chest_delta_q[2];
  logic chest_seen_q[2];

  // Prediction and fit
  logic corr_arrives;
  logic slip_arrives;
  logic corr_arrives_q;
  logic slip_arrives_q;
  logic [ANGLE_W-1:0] phase_quant;
  logic signed [SLOPE_W-1:0] slope_quant;
  logic [STATE_W-1:0] phase_new;
  logic signed [STATE_W-1:0] freq_new;
  logic signed [STATE_W-1:0] slope_next;
  logic signed [STATE_W-1:0] rate_next;
  logic signed [SLOPE_W-1:0] slope_out;
  logic signed [DELTA_W-1:0] delta;
  logic signed [STATE_W-1:0] flight_fc;
  logic signed [STATE_W-1:0] flight_off;

  // Residuals
  logic [PILOT_IDX_W:0] issued_q;
  logic [PILOT_IDX_W:0] summed;
  logic issue;
  logic signed [SE_W-1:0] sum_error;
  logic signed [SKE_W-1:0] sum_weighted;

  // Update
  logic issue_corr;
  logic corr_issued_q;
  logic unused_bits;

  // Hold data pilots until the packet's estimates are complete
  ck_pilot_track_hold #(
      .CFG(CFG)
  ) u_hold (
      .clk             (clk),
      .rst_n           (rst_n),
      .pil_valid       (pil_valid),
      .pil_index       (pil_index),
      .pil_data        (pil_data),
      .pil_tag         (pil_tag),
      .pilh_valid      (pilh_valid),
      .pilh_index      (pilh_index),
      .pilh_data       (pilh_data),
      .chest_corr_valid(chest_corr_valid),
      .held_valid      (held_valid),
      .held_tag        (held_tag),
      .held_index      (held_index),
      .held_data       (held_data),
      .held_chan       (held_chan)
  );

  // Measure every released pilot
  assign data_pilot = held_valid;
  assign held_ctx   = ctx_slots[held_tag.pkt];

  ck_pilot_track_front #(
      .CFG(CFG)
  ) u_front (
      .clk      (clk),
      .bin_data (held_data),
      .chan_data(held_chan),
      .ant_mask (held_ctx.ant_mask[NUM_ANT-1:0]),
      .qpsk     (pilot_table[held_index].qpsk),
      .angle    (front_angle)
  );

  // Number the pilots of each symbol and store their angles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count_q <= '0;
      in_bank_q  <= 1'b0;
      for (int unsigned s = 1; s <= FRONT_LATENCY; s++) begin
        front_q[s] <= '0;
      end
    end else begin
      front_q[1].valid    <= data_pilot;
      front_q[1].bank     <= in_bank_q;
      front_q[1].position <= in_count_q;
      front_q[1].index    <= held_index;
      for (int unsigned s = 2; s <= FRONT_LATENCY; s++) begin
        front_q[s] <= front_q[s-1];
      end
      if (data_pilot) begin
        in_count_q <= in_count_q + 1'b1;
        if (in_count_q == PILOT_IDX_W'(NUM_PILOTS - 1)) begin
          in_bank_q <= !in_bank_q;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (front_q[FRONT_LATENCY].valid) begin
      store_angle_q[front_q[FRONT_LATENCY].bank][front_q[FRONT_LATENCY].position] <= front_angle;
      store_index_q[front_q[FRONT_LATENCY].bank][front_q[FRONT_LATENCY].position] <=
          front_q[FRONT_LATENCY].index;
    end
  end

  // Track which symbols wait and which angles are present
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned b = 0; b < 2; b++) begin
        queued_q[b]      <= 1'b0;
        queue_tag_q[b]   <= '0;
        store_valid_q[b] <= '0;
      end
    end else begin
      if (front_q[FRONT_LATENCY].valid) begin
        store_valid_q[front_q[FRONT_LATENCY].bank][front_q[FRONT_LATENCY].position] <= 1'b1;
      end
      if (state_q == TRK_RESIDUAL && summed == (PILOT_IDX_W + 1)'(NUM_PILOTS)) begin
        store_valid_q[proc_bank_q] <= '0;
      end
      if (state_q == TRK_IDLE && queued_q[proc_bank_q]) begin
        queued_q[proc_bank_q] <= 1'b0;
      end
      if (data_pilot && in_count_q == '0) begin
        queued_q[in_bank_q]    <= 1'b1;
        queue_tag_q[in_bank_q] <= held_tag;
      end
    end
  end

  // Prepare the fit normalizer
  ck_pilot_track_norm u_norm (
      .clk        (clk),
      .rst_n      (rst_n),
      .pilot_table(pilot_table),
      .norm_ready (norm_ready),
      .centred    (centred),
      .sum_k      (sum_k),
      .inv        (inv),
      .inv_shift  (inv_shift)
  );

  // Remember the channel estimator's correction per packet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned p = 0; p < 2; p++) begin
        chest_delta_q[p] <= '0;
        chest_seen_q[p]  <= 1'b0;
      end
    end else begin
      if (state_q == TRK_INIT && step_q == INIT_LOAD) begin
        chest_seen_q[proc_tag_q.pkt] <= 1'b0;
      end
      if (chest_corr_valid) begin
        chest_seen_q[chest_corr.pkt] <= 1'b1;
        if (chest_corr.delta > DELTA_HIGH) begin
          chest_delta_q[chest_corr.pkt] <= DELTA_W'((1 << (DELTA_W - 1)) - 1);
        end else if (chest_corr.delta < DELTA_LOW) begin
          chest_delta_q[chest_corr.pkt] <= DELTA_W'(1 << (DELTA_W - 1));
        end else begin
          chest_delta_q[chest_corr.pkt] <= DELTA_W'(chest_corr.delta);
        end
      end
    end
  end

  // Run one symbol at a time
  assign proc_ctx = ctx_slots[queue_tag_q[proc_bank_q].pkt];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= TRK_IDLE;
      step_q       <= '0;
      proc_bank_q  <= 1'b0;
      proc_tag_q   <= '0;
      cp_long_q    <= 1'b0;
      phase_gain_q <= '0;
      freq_gain_q  <= '0;
      slope_gain_q <= '0;
      rate_gain_q  <= '0;
      nco_en_q     <= 1'b0;
      slip_en_q    <= 1'b0;
    end else begin
      step_q <= step_q + 1'b1;
      case (state_q)
        TRK_IDLE: begin
          step_q <= '0;
          if (queued_q[proc_bank_q]) begin
            proc_tag_q   <= queue_tag_q[proc_bank_q];
            cp_long_q    <= proc_ctx.cp_long;
            phase_gain_q <= proc_ctx.track.phase_gain;
            freq_gain_q  <= proc_ctx.track.freq_gain;
            slope_gain_q <= proc_ctx.track.slope_gain;
            rate_gain_q  <= proc_ctx.track.rate_gain;
            nco_en_q     <= proc_ctx.track.nco_en;
            slip_en_q    <= proc_ctx.track.slip_en;
            state_q      <= queue_tag_q[proc_bank_q].index == '0 ? TRK_INIT : TRK_PREDICT;
          end
        end
        TRK_INIT: begin
          if (step_q == INIT_LOAD) begin
            step_q  <= '0;
            state_q <= TRK_PREDICT;
          end
        end
        TRK_PREDICT: begin
          if (step_q == PREDICT_DONE) begin
            state_q <= TRK_RESIDUAL;
          end
        end
        TRK_RESIDUAL: begin
          step_q <= '0;
          if (summed == (PILOT_IDX_W + 1)'(NUM_PILOTS)) begin
            state_q <= TRK_FIT;
          end
        end
        TRK_FIT: begin
          if (step_q == FIT_FLIGHT) begin
            state_q     <= TRK_IDLE;
            proc_bank_q <= !proc_bank_q;
          end
        end
        default: begin
          state_q <= TRK_IDLE;
        end
      endcase
    end
  end

  // Note the corrections that the symbol carries
  assign corr_arrives = corr_pending_q && proc_tag_q.nco_ver == corr_ver_q;
  assign slip_arrives = slip_pending_q && proc_tag_q.slip;

  always_ff @(posedge clk) begin
    corr_arrives_q <= corr_arrives;
    slip_arrives_q <= slip_arrives;
  end

  // Issue the stored angles in arrival order
  assign issue = state_q == TRK_RESIDUAL && issued_q != (PILOT_IDX_W + 1)'(NUM_PILOTS)
      && store_valid_q[proc_bank_q][issued_q[PILOT_IDX_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else if (state_q == TRK_PREDICT) begin
      issued_q <= '0;
    end else if (issue) begin
      issued_q <= issued_q + 1'b1;
    end
  end

  // Sum the weighted residuals
  ck_pilot_track_residual u_residual (
      .clk         (clk),
      .rst_n       (rst_n),
      .pilot_table (pilot_table),
      .centred     (centred),
      .clear       (state_q == TRK_PREDICT),
      .issue       (issue),
      .angle       (store_angle_q[proc_bank_q][issued_q[PILOT_IDX_W-1:0]]),
      .index       (store_index_q[proc_bank_q][issued_q[PILOT_IDX_W-1:0]]),
      .phase_quant (phase_quant),
      .slope_quant (slope_quant),
      .summed      (summed),
      .sum_error   (sum_error),
      .sum_weighted(sum_weighted)
  );

  // Predict, fit and correct the filter state
  ck_pilot_track_filter u_filter (
      .clk         (clk),
      .phase       (phase_q),
      .freq        (freq_q),
      .slope       (slope_q),
      .rate        (rate_q),
      .corr_arrives(corr_arrives),
      .slip_arrives(slip_arrives),
      .corr_off    (corr_off_q),
      .corr_fc     (corr_fc_q),
      .slip_step   (slip_step_q),
      .sum_error   (sum_error),
      .sum_weighted(sum_weighted),
      .inv         (inv),
      .inv_shift   (inv_shift),
      .sum_k       (sum_k),
      .phase_gain  (phase_gain_q),
      .freq_gain   (freq_gain_q),
      .slope_gain  (slope_gain_q),
      .rate_gain   (rate_gain_q),
      .cp_long     (cp_long_q),
      .flight_init (state_q == TRK_INIT),
      .chest_delta (chest_delta_q[proc_tag_q.pkt]),
      .phase_quant (phase_quant),
      .slope_quant (slope_quant),
      .phase_new   (phase_new),
      .freq_new    (freq_new),
      .slope_next  (slope_next),
      .rate_next   (rate_next),
      .slope_out   (slope_out),
      .delta       (delta),
      .flight_fc   (flight_fc),
      .flight_off  (flight_off)
  );

  // Update the filter state and the corrections in flight
  assign issue_corr = nco_en_q && !corr_pending_q && proc_tag_q.nco_ver == corr_ver_q && delta != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q        <= '0;
      freq_q         <= '0;
      slope_q        <= '0;
      rate_q         <= '0;
      corr_pending_q <= 1'b0;
      corr_issued_q  <= 1'b0;
      corr_ver_q     <= '0;
      corr_fc_q      <= '0;
      corr_off_q     <= '0;
      slip_pending_q <= 1'b0;
      slip_step_q    <= '0;
      trk_valid      <= 1'b0;
      trk_tag        <= '0;
      trk_phase      <= '0;
      trk_slope      <= '0;
      corr_valid     <= 1'b0;
      corr           <= '0;
      slip_valid     <= 1'b0;
      slip           <= '0;
    end else begin
      trk_valid  <= 1'b0;
      corr_valid <= 1'b0;
      slip_valid <= 1'b0;

      // Start the packet from the channel estimator's correction
      if (state_q == TRK_INIT && step_q == INIT_LOAD) begin
        freq_q         <= flight_fc;
        phase_q        <= $unsigned(flight_fc >>> 1);
        slope_q        <= '0;
        rate_q         <= '0;
        corr_pending_q <= 1'b1;
        corr_ver_q     <= VER_W'(1);
        corr_fc_q      <= flight_fc;
        corr_off_q     <= flight_off;
        slip_pending_q <= 1'b0;
        if (!chest_seen_q[proc_tag_q.pkt]) begin
          freq_q     <= '0;
          phase_q    <= '0;
          corr_fc_q  <= '0;
          corr_off_q <= '0;
        end
      end

      if (state_q == TRK_FIT) begin
        if (step_q == FIT_STATE) begin
          phase_q <= phase_new;
          freq_q  <= freq_new;
          slope_q <= slope_next;
          rate_q  <= rate_next;
          if (corr_arrives_q) begin
            corr_pending_q <= 1'b0;
          end
          if (slip_arrives_q) begin
            slip_pending_q <= 1'b0;
          end
        end

        if (step_q == FIT_OUTPUT) begin
          trk_valid <= 1'b1;
          trk_tag   <= proc_tag_q;
          trk_phase <= phase_q[STATE_W-1:STATE_W-ANGLE_W] + ANGLE_W'(phase_q[STATE_W-ANGLE_W-1]);
          trk_slope <= slope_out;
          if (slip_en_q && !slip_pending_q && (slope_q > SLIP_LIMIT || slope_q < -SLIP_LIMIT)) begin
            slip_valid     <= 1'b1;
            slip.pkt       <= proc_tag_q.pkt;
            slip.late      <= slope_q < 0;
            slip_pending_q <= 1'b1;
            slip_step_q    <= slope_q < 0 ? SLIP_STEP : -SLIP_STEP;
          end
        end

        if (step_q == FIT_OUTPUT) begin
          corr_issued_q <= 1'b0;
        end

        if (step_q == FIT_ISSUE && issue_corr) begin
          corr_issued_q  <= 1'b1;
          corr_valid     <= 1'b1;
          corr.pkt       <= proc_tag_q.pkt;
          corr.delta     <= NCO_W'(delta);
          corr_pending_q <= 1'b1;
          corr_ver_q     <= corr_ver_q + 1'b1;
        end

        if (step_q == FIT_FLIGHT && corr_issued_q) begin
          corr_fc_q  <= flight_fc;
          corr_off_q <= flight_off;
        end
      end
    end
  end

  // Unused context fields
  assign unused_bits = ^{proc_ctx, held_ctx, chest_corr, proc_tag_q};

  // Assertions
  pilots_need_normalizer :
  assert property (@(posedge clk) disable iff (!rst_n) data_pilot |-> norm_ready);

  pilots_of_one_symbol :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_pilot && in_count_q != '0 |-> held_tag == queue_tag_q[in_bank_q]);

  symbol_queue_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_pilot && in_count_q == '0 |-> !queued_q[in_bank_q]);

  angle_store_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_q[FRONT_LATENCY].valid |->
      !store_valid_q[front_q[FRONT_LATENCY].bank][front_q[FRONT_LATENCY].position]);

  correction_from_current_version :
  assert property (@(posedge clk) disable iff (!rst_n) corr_valid |-> $past(
      proc_tag_q.nco_ver
  ) == corr_ver_q - 1'b1);

  one_slip_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) slip_valid |-> !$past(slip_pending_q));

  tracker_keeps_cadence :
  assert property (@(posedge clk) disable iff (!rst_n) trk_valid |=> !trk_valid);

endmodule
