// Pilot tracker

module ck_pilot_track
  import ck_pkg::*;
  import ck_arith_pkg::*;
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
  localparam int unsigned BIN_K_W = 10;
  localparam int unsigned CENTRED_W = 14;
  localparam int unsigned SUM_K_W = 13;
  localparam int unsigned INV_W = 18;
  localparam int unsigned INV_SHIFT_W = 5;
  localparam int unsigned STATE_W = 32;
  localparam int unsigned DELTA_W = 22;
  localparam int unsigned FREQ_W = 24;
  localparam int unsigned K_W = 16;
  localparam int unsigned ERROR_W = 14;
  localparam int unsigned SE_W = 18;
  localparam int unsigned SKE_W = 31;
  localparam int unsigned P7_W = SKE_W - 7;
  localparam int unsigned FIT_PROD_W = P7_W + INV_W + 1;
  localparam int unsigned FIT_T_W = 18;
  localparam int unsigned PHASE_PROD_W = SLOPE_W + SUM_K_W;
  localparam int unsigned DIFF_W = 30;
  localparam int unsigned ANGLE_PROD_W = SLOPE_W + BIN_K_W;
  localparam int unsigned WEIGHT_PROD_W = CENTRED_W + ERROR_W;
  localparam int unsigned DELTA_PROD_W = FREQ_W + K_W;
  localparam int unsigned STEP_W = 5;
  localparam int unsigned RESIDUAL_DEPTH = 8;
  localparam int unsigned GAIN_W = 4;
  localparam int unsigned HOLD_COUNT_W = PILOT_IDX_W + 1;

  // Fixed-point limits
  localparam logic signed [STATE_W-1:0] SLOPE_LIMIT = 1 << 30;
  localparam logic signed [STATE_W-1:0] RATE_LIMIT = 1 << 28;
  localparam logic signed [STATE_W-1:0] SLIP_LIMIT = 1 << 28;
  localparam logic signed [STATE_W-1:0] SLIP_STEP = 1 << 29;
  localparam logic signed [STATE_W-1:0] DELTA_HIGH = (1 << (DELTA_W - 1)) - 1;
  localparam logic signed [STATE_W-1:0] DELTA_LOW = -(1 << (DELTA_W - 1));
  localparam logic signed [STATE_W-1:0] FREQ_HIGH = (1 << (FREQ_W - 1)) - 1;
  localparam logic signed [STATE_W-1:0] FREQ_LOW = -(1 << (FREQ_W - 1));
  localparam logic signed [ERROR_W-1:0] ERROR_LIMIT = (1 << 13) - 1;
  localparam logic signed [ERROR_W-1:0] ERROR_FLOOR = -(1 << 13);
  localparam logic [K_W-1:0] K_CP_SHORT = K_W'(29127);
  localparam logic [K_W-1:0] K_CP_LONG = K_W'(26214);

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
    ck_tag_t                   tag;
    logic [PILOT_IDX_W-1:0]    index;
    ck_bin_t [CFG.num_ant-1:0] data;
  } held_pilot_t;

  typedef struct packed {
    logic                   valid;
    logic                   bank;
    logic [PILOT_IDX_W-1:0] position;
    logic [PILOT_IDX_W-1:0] index;
  } front_side_t;

  // Saturate a state word to plus or minus a limit
  function automatic logic signed [STATE_W-1:0] clamp(input logic signed [STATE_W-1:0] value,
                                                      input logic signed [STATE_W-1:0] limit);
    if (value > limit) begin
      return limit;
    end else if (value < -limit) begin
      return -limit;
    end
    return value;
  endfunction

  // Round a slope state to the output slope and saturate it
  function automatic logic signed [SLOPE_W-1:0] slope_quant(input logic signed [STATE_W-1:0] value);
    logic signed [SLOPE_W+3:0] rounded;
    rounded = (SLOPE_W + 4)'(value >>> 14) + $signed((SLOPE_W + 4)'({1'b0, value[13]}));
    if (rounded > $signed((SLOPE_W + 4)'((1 << (SLOPE_W - 1)) - 1))) begin
      return $signed(SLOPE_W'((1 << (SLOPE_W - 1)) - 1));
    end else if (rounded < -$signed((SLOPE_W + 4)'(1 << (SLOPE_W - 1)))) begin
      return $signed(SLOPE_W'(1 << (SLOPE_W - 1)));
    end
    return $signed(rounded[SLOPE_W-1:0]);
  endfunction

  // Add two state words, with a carry in for a difference
  function automatic logic [STATE_W-1:0] state_add(
      input logic [STATE_W-1:0] a, input logic [STATE_W-1:0] b, input logic carry_in);
    return STATE_W'(fast_add(ADD_MAX_W'(a), ADD_MAX_W'(b), carry_in));
  endfunction

  // Read a table bin as a signed bin number
  function automatic logic signed [BIN_K_W-1:0] signed_bin(input logic [BIN_IDX_W-1:0] bin);
    return $signed({bin[BIN_IDX_W-1], bin});
  endfunction

  // Pilot estimates
  ck_chan_t estimate_q[NUM_PILOTS][NUM_ANT];
  ck_chan_t front_chan[NUM_ANT];
  ck_ctx_t held_ctx;

  // Hold queue
  logic long_pilot;
  logic data_arrival;
  logic [NUM_PILOTS-1:0] estimate_seen_q;
  logic chest_arrived_q;
  logic set_complete;
  logic [PILOT_IDX_W-1:0] hold_write_q;
  logic [PILOT_IDX_W-1:0] hold_read_q;
  logic [HOLD_COUNT_W-1:0] hold_count_q;
  logic hold_release;
  logic held_valid_q;
  held_pilot_t hold_in;
  held_pilot_t held;
  ck_bin_t held_data[NUM_ANT];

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

  // Prediction
  logic corr_arrives;
  logic slip_arrives;
  logic corr_arrives_q;
  logic slip_arrives_q;
  logic [STATE_W-1:0] phase_sum_q;
  logic signed [STATE_W-1:0] slope_sum_q;
  logic signed [STATE_W-1:0] off_sel_q;
  logic signed [STATE_W-1:0] fc_sel_q;
  logic signed [STATE_W-1:0] step_sel_q;
  logic [STATE_W-1:0] phase_pred_q;
  logic signed [STATE_W-1:0] freq_pred_q;
  logic signed [STATE_W-1:0] slope_step_q;
  logic signed [STATE_W-1:0] slope_pred_q;
  logic [ANGLE_W-1:0] phase_quant_q;
  logic signed [SLOPE_W-1:0] slope_quant_q;

  // Residuals
  logic [PILOT_IDX_W:0] issued_q;
  logic [PILOT_IDX_W:0] summed_q;
  logic issue;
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
  logic signed [SE_W-1:0] sum_error_q;
  logic signed [SKE_W-1:0] sum_weighted_q;

  // Fit
  logic signed [P7_W-1:0] p7;
  logic signed [INV_W:0] inv_signed;
  logic signed [FIT_PROD_W-1:0] fit_prod;
  logic signed [FIT_PROD_W-1:0] fit_t_q;
  logic signed [FIT_T_W-1:0] fit_t18_q;
  logic signed [FIT_T_W-1:0] fit_round;
  logic signed [SLOPE_W-1:0] d_slope_q;
  logic signed [PHASE_PROD_W-1:0] phase_prod;
  logic signed [DIFF_W-1:0] diff_q;
  logic signed [DIFF_W-12:0] diff_round;
  logic signed [SLOPE_W-1:0] d_phase_q;

  // Update
  logic signed [STATE_W-1:0] inc_phase_q;
  logic signed [STATE_W-1:0] inc_freq_q;
  logic signed [STATE_W-1:0] inc_slope_q;
  logic signed [STATE_W-1:0] inc_rate_q;
  logic [STATE_W-1:0] phase_new_q;
  logic signed [STATE_W-1:0] freq_new_q;
  logic signed [STATE_W-1:0] slope_new_q;
  logic signed [STATE_W-1:0] rate_new_q;
  logic signed [FREQ_W-1:0] freq_short_q;
  logic signed [DELTA_PROD_W-1:0] delta_prod;
  logic signed [DELTA_PROD_W-16:0] delta_round;
  logic signed [DELTA_W-1:0] delta_q;
  logic signed [DELTA_W-1:0] flight_in_q;
  logic signed [STATE_W-1:0] flight_high_q;
  logic signed [STATE_W-1:0] flight_low_q;
  logic signed [STATE_W-1:0] flight_off_q;
  logic signed [STATE_W-1:0] flight_fc_q;
  logic signed [STATE_W-1:0] flight_off_q2;
  logic signed [STATE_W-1:0] flight_fc;
  logic signed [STATE_W-1:0] flight_off;
  logic issue_corr;
  logic corr_issued_q;
  logic unused_bits;

  // Keep the pilot estimates
  always_ff @(posedge clk) begin
    if (pilh_valid) begin
      for (int unsigned a = 0; a < NUM_ANT; a++) begin
        estimate_q[pilh_index][a] <= pilh_data[a];
      end
    end
  end

  // Hold data pilots until the packet's estimates are complete
  // A pilot of a long symbol starts the next packet's estimate set and drops
  // data pilots that never saw theirs.
  assign long_pilot   = pil_valid && pil_tag.kind != CK_KIND_DATA;
  assign data_arrival = pil_valid && pil_tag.kind == CK_KIND_DATA;
  assign set_complete = &estimate_seen_q && chest_arrived_q;
  assign hold_release = set_complete && hold_count_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      estimate_seen_q <= '0;
      chest_arrived_q <= 1'b0;
      hold_write_q    <= '0;
      hold_read_q     <= '0;
      hold_count_q    <= '0;
      held_valid_q    <= 1'b0;
    end else begin
      held_valid_q <= hold_release && !long_pilot;
      if (long_pilot) begin
        estimate_seen_q <= '0;
        chest_arrived_q <= 1'b0;
        hold_read_q     <= hold_write_q;
        hold_count_q    <= '0;
      end else begin
        if (hold_release) begin
          hold_read_q <= hold_read_q + 1'b1;
        end
        if (data_arrival && !hold_release) begin
          hold_count_q <= hold_count_q + 1'b1;
        end else if (!data_arrival && hold_release) begin
          hold_count_q <= hold_count_q - 1'b1;
        end
      end
      if (data_arrival) begin
        hold_write_q <= hold_write_q + 1'b1;
      end
      if (pilh_valid) begin
        estimate_seen_q[pilh_index] <= 1'b1;
      end
      if (chest_corr_valid) begin
        chest_arrived_q <= 1'b1;
      end
    end
  end

  always_comb begin
    hold_in.tag   = pil_tag;
    hold_in.index = pil_index;
    for (int unsigned a = 0; a < NUM_ANT; a++) begin
      hold_in.data[a] = pil_data[a];
    end
  end

  ck_ram_1r1w #(
      .DEPTH(NUM_PILOTS),
      .WIDTH($bits(held_pilot_t))
  ) u_hold (
      .clk    (clk),
      .wr_en  (data_arrival),
      .wr_addr(hold_write_q),
      .wr_data(hold_in),
      .rd_en  (hold_release),
      .rd_addr(hold_read_q),
      .rd_data(held)
  );

  // Measure every released pilot
  assign data_pilot = held_valid_q;
  assign held_ctx   = ctx_slots[held.tag.pkt];

  always_comb begin
    for (int unsigned a = 0; a < NUM_ANT; a++) begin
      held_data[a]  = held.data[a];
      front_chan[a] = estimate_q[held.index][a];
    end
  end

  ck_pilot_track_front #(
      .CFG(CFG)
  ) u_front (
      .clk      (clk),
      .bin_data (held_data),
      .chan_data(front_chan),
      .ant_mask (held_ctx.ant_mask[NUM_ANT-1:0]),
      .qpsk     (pilot_table[held.index].qpsk),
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
      front_q[1].index    <= held.index;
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
      if (state_q == TRK_RESIDUAL && summed_q == (PILOT_IDX_W + 1)'(NUM_PILOTS)) begin
        store_valid_q[proc_bank_q] <= '0;
      end
      if (state_q == TRK_IDLE && queued_q[proc_bank_q]) begin
        queued_q[proc_bank_q] <= 1'b0;
      end
      if (data_pilot && in_count_q == '0) begin
        queued_q[in_bank_q]    <= 1'b1;
        queue_tag_q[in_bank_q] <= held.tag;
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
          if (summed_q == (PILOT_IDX_W + 1)'(NUM_PILOTS)) begin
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

  // Predict the phase and slope of the symbol
  // The selects are registered ahead of the adds so that no mux shares a
  // stage with a 32-bit add.
  assign corr_arrives = corr_pending_q && proc_tag_q.nco_ver == corr_ver_q;
  assign slip_arrives = slip_pending_q && proc_tag_q.slip;

  always_ff @(posedge clk) begin
    corr_arrives_q <= corr_arrives;
    slip_arrives_q <= slip_arrives;
    phase_sum_q    <= state_add(phase_q, freq_q, 1'b0);
    slope_sum_q    <= state_add(slope_q, rate_q, 1'b0);
    off_sel_q      <= '0;
    fc_sel_q       <= '0;
    step_sel_q     <= '0;
    if (corr_arrives) begin
      off_sel_q <= corr_off_q;
      fc_sel_q  <= corr_fc_q;
    end
    if (slip_arrives) begin
      step_sel_q <= slip_step_q;
    end
  end

  always_ff @(posedge clk) begin
    phase_pred_q <= state_add(phase_sum_q, ~off_sel_q, 1'b1);
    freq_pred_q  <= state_add(freq_q, ~fc_sel_q, 1'b1);
    slope_step_q <= state_add(slope_sum_q, step_sel_q, 1'b0);
  end

  always_ff @(posedge clk) begin
    slope_pred_q <= clamp(slope_step_q, SLOPE_LIMIT);
    phase_quant_q <= phase_pred_q[STATE_W-1:STATE_W-ANGLE_W] + ANGLE_W'(phase_pred_q[STATE_W-ANGLE_W-1]);
    slope_quant_q <= slope_quant(slope_pred_q);
  end

  // Issue the stored angles in arrival order
  assign issue = state_q == TRK_RESIDUAL && issued_q != (PILOT_IDX_W + 1)'(NUM_PILOTS)
      && store_valid_q[proc_bank_q][issued_q[PILOT_IDX_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q         <= '0;
      summed_q         <= '0;
      residual_valid_q <= '0;
      sum_error_q      <= '0;
      sum_weighted_q   <= '0;
    end else begin
      residual_valid_q <= {residual_valid_q[RESIDUAL_DEPTH-1:1], issue};
      if (state_q == TRK_PREDICT) begin
        issued_q       <= '0;
        summed_q       <= '0;
        sum_error_q    <= '0;
        sum_weighted_q <= '0;
      end else begin
        if (issue) begin
          issued_q <= issued_q + 1'b1;
        end
        if (residual_valid_q[6]) begin
          sum_error_q <= sum_error_q + SE_W'(error_q);
        end
        if (residual_valid_q[8]) begin
          sum_weighted_q <= SKE_W'(fast_add(
              ADD_MAX_W'(sum_weighted_q), ADD_MAX_W'(weighted), 1'b0
          ));
          summed_q <= summed_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    read_angle_q <= store_angle_q[proc_bank_q][issued_q[PILOT_IDX_W-1:0]];
    read_index_q <= store_index_q[proc_bank_q][issued_q[PILOT_IDX_W-1:0]];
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
      .a  (slope_quant_q),
      .b  (bin_k_q),
      .p  (angle_prod)
  );

  assign pred_fine = {phase_quant_q, 8'h80} + $unsigned((ANGLE_W + 8)'(angle_prod));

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

  // Fit the slope
  assign p7 = P7_W'(sum_weighted_q >>> 7);
  assign inv_signed = $signed({1'b0, inv});

  ck_mul #(
      .A_W(P7_W),
      .B_W(INV_W + 1)
  ) u_fit_slope (
      .clk(clk),
      .a  (p7),
      .b  (inv_signed),
      .p  (fit_prod)
  );

  assign fit_round = (fit_t18_q + FIT_T_W'(1)) >>> 1;

  always_ff @(posedge clk) begin
    fit_t_q <= fit_prod >>> (inv_shift - INV_SHIFT_W'(1'b1));
    if (fit_t_q > FIT_PROD_W'((1 << (FIT_T_W - 1)) - 1)) begin
      fit_t18_q <= FIT_T_W'((1 << (FIT_T_W - 1)) - 1);
    end else if (fit_t_q < -FIT_PROD_W'(1 << (FIT_T_W - 1))) begin
      fit_t18_q <= FIT_T_W'(1 << (FIT_T_W - 1));
    end else begin
      fit_t18_q <= $signed(fit_t_q[FIT_T_W-1:0]);
    end
    if (fit_round > FIT_T_W'((1 << (SLOPE_W - 1)) - 1)) begin
      d_slope_q <= SLOPE_W'((1 << (SLOPE_W - 1)) - 1);
    end else if (fit_round < -FIT_T_W'(1 << (SLOPE_W - 1))) begin
      d_slope_q <= SLOPE_W'(1 << (SLOPE_W - 1));
    end else begin
      d_slope_q <= $signed(fit_round[SLOPE_W-1:0]);
    end
  end

  // Fit the phase at bin 0
  ck_mul #(
      .A_W(SLOPE_W),
      .B_W(SUM_K_W)
  ) u_fit_phase (
      .clk(clk),
      .a  (d_slope_q),
      .b  (sum_k),
      .p  (phase_prod)
  );

  assign diff_round = (DIFF_W - 11)'(diff_q >>> 12) + $signed((DIFF_W - 11)'({1'b0, diff_q[11]}));

  always_ff @(posedge clk) begin
    diff_q <= (DIFF_W'(sum_error_q) <<< 8) - DIFF_W'(phase_prod);
    if (diff_round > (DIFF_W - 11)'((1 << (SLOPE_W - 1)) - 1)) begin
      d_phase_q <= SLOPE_W'((1 << (SLOPE_W - 1)) - 1);
    end else if (diff_round < -(DIFF_W - 11)'(1 << (SLOPE_W - 1))) begin
      d_phase_q <= SLOPE_W'(1 << (SLOPE_W - 1));
    end else begin
      d_phase_q <= $signed(diff_round[SLOPE_W-1:0]);
    end
  end

  // Scale the innovations by the gains
  always_ff @(posedge clk) begin
    inc_phase_q <= (STATE_W'(d_phase_q) <<< 16) >>> phase_gain_q;
    inc_freq_q  <= (STATE_W'(d_phase_q) <<< 16) >>> freq_gain_q;
    inc_slope_q <= (STATE_W'(d_slope_q) <<< 14) >>> slope_gain_q;
    inc_rate_q  <= (STATE_W'(d_slope_q) <<< 14) >>> rate_gain_q;
  end

  always_ff @(posedge clk) begin
    phase_new_q <= state_add(phase_pred_q, inc_phase_q, 1'b0);
    freq_new_q  <= state_add(freq_pred_q, inc_freq_q, 1'b0);
    slope_new_q <= state_add(slope_pred_q, inc_slope_q, 1'b0);
    rate_new_q  <= state_add(rate_q, inc_rate_q, 1'b0);
  end

  // Convert the frequency into a phase increment
  always_ff @(posedge clk) begin
    if ((freq_q >>> 8) > FREQ_HIGH) begin
      freq_short_q <= FREQ_W'((1 << (FREQ_W - 1)) - 1);
    end else if ((freq_q >>> 8) < FREQ_LOW) begin
      freq_short_q <= FREQ_W'(1 << (FREQ_W - 1));
    end else begin
      freq_short_q <= FREQ_W'(freq_q >>> 8);
    end
  end

  ck_mul #(
      .A_W(FREQ_W),
      .B_W(K_W)
  ) u_delta (
      .clk(clk),
      .a  (freq_short_q),
      .b  ($signed(cp_long_q ? K_CP_LONG : K_CP_SHORT)),
      .p  (delta_prod)
  );

  assign delta_round = (DELTA_PROD_W - 15)'(delta_prod >>> 16) + $signed(
      (DELTA_PROD_W - 15)'({1'b0, delta_prod[15]})
  );

  always_ff @(posedge clk) begin
    if (delta_round > (DELTA_PROD_W - 15)'((1 << (DELTA_W - 1)) - 1)) begin
      delta_q <= DELTA_W'((1 << (DELTA_W - 1)) - 1);
    end else if (delta_round < -(DELTA_PROD_W - 15)'(1 << (DELTA_W - 1))) begin
      delta_q <= DELTA_W'(1 << (DELTA_W - 1));
    end else begin
      delta_q <= $signed(delta_round[DELTA_W-1:0]);
    end
  end

  // Turn a delta into its effect on the symbol phases
  // FC is delta times the symbol period and OFF is delta times 511 / 2.
  always_ff @(posedge clk) begin
    flight_in_q   <= state_q == TRK_INIT ? chest_delta_q[proc_tag_q.pkt] : delta_q;
    flight_high_q <= STATE_W'(flight_in_q) <<< 9;
    flight_low_q  <= STATE_W'(flight_in_q) <<< (cp_long_q ? 7 : 6);
    flight_off_q  <= state_add(STATE_W'(flight_in_q) <<< 9, ~STATE_W'(flight_in_q), 1'b1);
  end

  always_ff @(posedge clk) begin
    flight_fc_q   <= state_add(flight_high_q, flight_low_q, 1'b0);
    flight_off_q2 <= flight_off_q;
  end

  assign flight_fc = flight_fc_q;
  assign flight_off = flight_off_q2 >>> 1;

  // Update the filter state and the corrections in flight
  assign issue_corr = nco_en_q && !corr_pending_q && proc_tag_q.nco_ver == corr_ver_q && delta_q != '0;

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
          phase_q <= phase_new_q;
          freq_q  <= freq_new_q;
          slope_q <= clamp(slope_new_q, SLOPE_LIMIT);
          rate_q  <= clamp(rate_new_q, RATE_LIMIT);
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
          trk_slope <= slope_quant(slope_q);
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
          corr.delta     <= NCO_W'(delta_q);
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

  // Bits below the kept part of each product and unused context fields
  assign unused_bits = ^{proc_ctx, held_ctx, angle_prod[ANGLE_PROD_W-1:ANGLE_W+8], pred_fine[7:0],
                         sum_weighted_q[6:0], delta_prod[DELTA_PROD_W-1],
                         fit_prod, flight_off_q2[0], chest_corr, proc_tag_q};

  // Assertions
  hold_queue_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_arrival |-> hold_count_q != HOLD_COUNT_W'(NUM_PILOTS) || hold_release);

  estimates_before_release :
  assert property (@(posedge clk) disable iff (!rst_n) hold_release |-> !pilh_valid);

  pilots_need_normalizer :
  assert property (@(posedge clk) disable iff (!rst_n) data_pilot |-> norm_ready);

  pilots_of_one_symbol :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_pilot && in_count_q != '0 |-> held.tag == queue_tag_q[in_bank_q]);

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
