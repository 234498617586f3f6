// Equalizer and combiner

module ck_equalize
  import ck_pkg::*;
#(
    parameter ck_cfg_t     CFG           = CK_CFG_BUILD,
    parameter int unsigned CH_RD_LATENCY = 2,
    parameter int unsigned PASS_DELAY    = 80,
    parameter type         beat_t        = ck_axis_beat_t
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  ck_ctx_slots_t                   ctx_slots,
    input  ck_pilot_mask_t                  pilot_mask,
    input  logic                            sym_ready,
    input  logic                            sym_slot,
    input  ck_tag_t                         sym_tag,
    input  logic           [     EXP_W-1:0] sym_exp,
    input  logic                            trk_valid,
    input  ck_tag_t                         trk_tag,
    input  logic           [   ANGLE_W-1:0] trk_phase,
    input  logic signed    [   SLOPE_W-1:0] trk_slope,
    output logic                            eq_rd_en,
    output logic                            eq_rd_slot,
    output logic           [PAIR_IDX_W-1:0] eq_rd_pair,
    input  ck_bin_pair_t                    eq_rd_data[CFG.num_ant],
    output logic                            ch_rd_en,
    output logic           [PAIR_IDX_W-1:0] ch_rd_pair,
    input  ck_chan_pair_t                   ch_rd_data[CFG.num_ant],
    output logic                            beat_valid,
    output beat_t                           beat,
    output logic                            beat_pkt
);

  localparam int unsigned NUM_ANT = CFG.num_ant;
  localparam int unsigned BIN_K_W = 10;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned NUM_PAIRS = USED_HALF + 1;
  localparam logic [COUNT_W-1:0] LAST_COUNT = COUNT_W'(NUM_PAIRS - 1);
  localparam logic [COUNT_W-1:0] DC_COUNT = COUNT_W'(USED_HALF / 2);
  localparam logic [PAIR_IDX_W-1:0] FIRST_PAIR = PAIR_IDX_W'((FFT_N - USED_HALF) / 2);
  localparam int unsigned MIN_PERIOD_CYCLES = (FFT_N + CP_SHORT) / 2;
  localparam int unsigned BIN_DELAY = CH_RD_LATENCY - 2;
  localparam int unsigned LANE_LATENCY = 25;
  localparam int unsigned SIDE_DEPTH = CH_RD_LATENCY + LANE_LATENCY;
  localparam int unsigned DELAY_W = unsigned'($clog2(PASS_DELAY + 1));
  localparam logic [DELAY_W-1:0] DELAY_LAST = 1;
  localparam int unsigned BEAT_COUNT_W = unsigned'($clog2(BEATS_PER_SYMBOL));
  localparam logic [BEAT_COUNT_W-1:0] LAST_BEAT = BEAT_COUNT_W'(BEATS_PER_SYMBOL - 1);

  typedef struct packed {
    logic               valid;
    logic [COUNT_W-1:0] count;
    logic               keep0;
    logic               keep1;
  } side_t;

  // Pass request
  logic pending_q;
  logic pending_slot_q;
  ck_tag_t pending_tag_q;
  logic [EXP_W-1:0] pending_exp_q;
  logic [DELAY_W-1:0] delay_q;
  logic start;

  // Tracker result
  logic hold_valid_q;
  ck_tag_t hold_tag_q;
  logic [ANGLE_W-1:0] hold_phase_q;
  logic signed [SLOPE_W-1:0] hold_slope_q;
  logic pick_valid;
  ck_tag_t pick_tag;
  logic [ANGLE_W-1:0] pick_phase;
  logic signed [SLOPE_W-1:0] pick_slope;
  logic pick_match;
  ck_ctx_t pending_ctx;

  // Pass state
  logic active_q;
  logic [COUNT_W-1:0] count_q;
  logic [PAIR_IDX_W-1:0] pair_q;
  logic slot_q;
  ck_tag_t tag_q;
  logic [EXP_W-1:0] exp_q;
  logic [NUM_ANT-1:0] ant_mask_q;
  logic [WEIGHT_W-1:0] out_scale_q;
  logic [WEIGHT_W-1:0] weight_scale_q;
  logic [ANGLE_W-1:0] phase_q;
  logic signed [SLOPE_W-1:0] slope_q;

  // Bin side information
  side_t side_q[1:SIDE_DEPTH];
  logic [PAIR_IDX_W-1:0] mask_pair_q;
  logic [1:0] pilot_bits;
  logic signed [BIN_K_W-1:0] bin_k[2];

  // Lanes
  ck_bin_t lane_bin[2][NUM_ANT];
  ck_chan_t lane_chan[2][NUM_ANT];
  ck_lane_t lane_out[2];

  // Packer
  side_t out_side;
  logic spare_valid_q;
  ck_lane_t spare_q;
  logic [BEAT_COUNT_W-1:0] beat_count_q;
  logic emit;
  ck_lane_t emit_low;
  ck_lane_t emit_high;
  logic unused_fields;

  // Accept data symbols
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q      <= 1'b0;
      pending_slot_q <= 1'b0;
      pending_tag_q  <= '0;
      pending_exp_q  <= '0;
      delay_q        <= '0;
    end else if (sym_ready && sym_tag.kind == CK_KIND_DATA) begin
      pending_q      <= 1'b1;
      pending_slot_q <= sym_slot;
      pending_tag_q  <= sym_tag;
      pending_exp_q  <= sym_exp;
      delay_q        <= DELAY_W'(PASS_DELAY - 1);
    end else if (pending_q) begin
      delay_q <= delay_q - 1'b1;
      if (start) begin
        pending_q <= 1'b0;
      end
    end
  end

  assign start = pending_q && delay_q == DELAY_LAST;

  // Keep the last tracker result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      hold_tag_q   <= '0;
      hold_phase_q <= '0;
      hold_slope_q <= '0;
    end else if (trk_valid) begin
      hold_valid_q <= 1'b1;
      hold_tag_q   <= trk_tag;
      hold_phase_q <= trk_phase;
      hold_slope_q <= trk_slope;
    end
  end

  // Pick the tracker result that names the symbol
  assign pick_valid = trk_valid || hold_valid_q;
  assign pick_tag = trk_valid ? trk_tag : hold_tag_q;
  assign pick_phase = trk_valid ? trk_phase : hold_phase_q;
  assign pick_slope = trk_valid ? trk_slope : hold_slope_q;
  assign pick_match = pick_valid && pick_tag.pkt == pending_tag_q.pkt
      && pick_tag.kind == pending_tag_q.kind && pick_tag.index == pending_tag_q.index;
  assign pending_ctx = ctx_slots[pending_tag_q.pkt];

  // Run the pass over 201 pairs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      count_q  <= '0;
      pair_q   <= '0;
    end else if (start) begin
      active_q <= 1'b1;
      count_q  <= '0;
      pair_q   <= FIRST_PAIR;
    end else if (active_q) begin
      count_q <= count_q + 1'b1;
      pair_q  <= pair_q + 1'b1;
      if (count_q == LAST_COUNT) begin
        active_q <= 1'b0;
      end
    end
  end

  // Sample the settings of the pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q         <= 1'b0;
      tag_q          <= '0;
      exp_q          <= '0;
      ant_mask_q     <= '0;
      out_scale_q    <= '0;
      weight_scale_q <= '0;
      phase_q        <= '0;
      slope_q        <= '0;
    end else if (start) begin
      slot_q         <= pending_slot_q;
      tag_q          <= pending_tag_q;
      exp_q          <= pending_exp_q;
      ant_mask_q     <= pending_ctx.ant_mask[NUM_ANT-1:0];
      out_scale_q    <= pending_ctx.eq.out_scale;
      weight_scale_q <= pending_ctx.eq.weight_scale;
      phase_q        <= '0;
      slope_q        <= '0;
      if (pick_match) begin
        phase_q <= pick_phase;
        slope_q <= pick_slope;
      end
    end
  end

  assign eq_rd_en   = active_q;
  assign eq_rd_slot = slot_q;
  assign eq_rd_pair = pair_q;
  assign ch_rd_en   = active_q;
  assign ch_rd_pair = pair_q;

  // Mark the data bins of the pair
  // Lane 0 of the middle pair is DC and lane 1 of the last pair lies past
  // the band edge; every other bin of the pass is used.
  assign pilot_bits = pilot_mask[{mask_pair_q, 1'b0}+:2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_pair_q <= '0;
      for (int unsigned s = 1; s <= SIDE_DEPTH; s++) begin
        side_q[s] <= '0;
      end
    end else begin
      mask_pair_q     <= pair_q;
      side_q[1].valid <= active_q;
      side_q[1].count <= count_q;
      side_q[1].keep0 <= active_q && count_q != DC_COUNT;
      side_q[1].keep1 <= active_q && count_q != LAST_COUNT;
      side_q[2].valid <= side_q[1].valid;
      side_q[2].count <= side_q[1].count;
      side_q[2].keep0 <= side_q[1].keep0 && !pilot_bits[0];
      side_q[2].keep1 <= side_q[1].keep1 && !pilot_bits[1];
      for (int unsigned s = 3; s <= SIDE_DEPTH; s++) begin
        side_q[s] <= side_q[s-1];
      end
    end
  end

  // Align bins with the channel estimate
  if (BIN_DELAY == 0) begin : g_bin_direct
    always_comb begin
      for (int unsigned a = 0; a < NUM_ANT; a++) begin
        lane_bin[0][a] = eq_rd_data[a][0];
        lane_bin[1][a] = eq_rd_data[a][1];
      end
    end
  end else begin : g_bin_delay
    ck_bin_pair_t bin_delay_q[BIN_DELAY][NUM_ANT];

    always_ff @(posedge clk) begin
      bin_delay_q[0] <= eq_rd_data;
      for (int unsigned s = 1; s < BIN_DELAY; s++) begin
        bin_delay_q[s] <= bin_delay_q[s-1];
      end
    end

    always_comb begin
      for (int unsigned a = 0; a < NUM_ANT; a++) begin
        lane_bin[0][a] = bin_delay_q[BIN_DELAY-1][a][0];
        lane_bin[1][a] = bin_delay_q[BIN_DELAY-1][a][1];
      end
    end
  end

  always_comb begin
    for (int unsigned a = 0; a < NUM_ANT; a++) begin
      lane_chan[0][a] = ch_rd_data[a][0];
      lane_chan[1][a] = ch_rd_data[a][1];
    end
  end

  // Number the bins, 2c - 200 and 2c - 199
  assign bin_k[0] = $signed(
      {1'b0, side_q[CH_RD_LATENCY].count, 1'b0}
  ) - $signed(
      BIN_K_W'(USED_HALF)
  );
  assign bin_k[1] = bin_k[0] + BIN_K_W'(1);

  // Equalize both lanes
  for (genvar l = 0; l < 2; l++) begin : g_lane
    ck_equalize_lane #(
        .CFG(CFG)
    ) u_lane (
        .clk         (clk),
        .bin_data    (lane_bin[l]),
        .chan_data   (lane_chan[l]),
        .bin_k       (bin_k[l]),
        .ant_mask    (ant_mask_q),
        .phase       (phase_q),
        .slope       (slope_q),
        .out_scale   (out_scale_q),
        .weight_scale(weight_scale_q),
        .block_exp   (exp_q),
        .lane        (lane_out[l])
    );
  end

  // Pack data bins two per beat
  assign out_side = side_q[SIDE_DEPTH];

  always_comb begin
    emit      = 1'b0;
    emit_low  = lane_out[0];
    emit_high = lane_out[1];
    if (spare_valid_q) begin
      emit_low = spare_q;
      if (out_side.keep0) begin
        emit = 1'b1;
      end else if (out_side.keep1) begin
        emit      = 1'b1;
        emit_high = lane_out[1];
      end
      if (out_side.keep0) begin
        emit_high = lane_out[0];
      end
    end else begin
      emit = out_side.keep0 && out_side.keep1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_valid_q <= 1'b0;
      spare_q       <= '0;
    end else if (out_side.keep0 ^ out_side.keep1) begin
      spare_valid_q <= !spare_valid_q;
      spare_q       <= out_side.keep0 ? lane_out[0] : lane_out[1];
    end else if (out_side.keep0 && out_side.keep1 && spare_valid_q) begin
      spare_q <= lane_out[1];
    end
  end

  // Drive the beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q <= '0;
      beat_valid   <= 1'b0;
      beat         <= '0;
      beat_pkt     <= 1'b0;
    end else begin
      beat_valid <= emit;
      if (emit) begin
        beat_count_q        <= beat_count_q == LAST_BEAT ? '0 : beat_count_q + 1'b1;
        beat.data[0]        <= emit_low;
        beat.data[1]        <= emit_high;
        beat.last           <= beat_count_q == LAST_BEAT;
        beat.user.pkt_first <= beat_count_q == '0 && tag_q.index == '0;
        beat.user.pkt_last  <= beat_count_q == LAST_BEAT && tag_q.last;
        beat.user.early_end <= 1'b0;
        beat_pkt            <= tag_q.pkt;
      end
    end
  end

  // Settings of other units and tag fields that do not change the output
  assign unused_fields = ^{pending_ctx, pick_tag, tag_q};

  // Parameter checks
  if (CH_RD_LATENCY < 2) begin : g_latency_check
    $error("ck_equalize: CH_RD_LATENCY must be at least 2");
  end

  if (PASS_DELAY < 2 || PASS_DELAY + NUM_PAIRS >= MIN_PERIOD_CYCLES) begin : g_delay_check
    $error("ck_equalize: PASS_DELAY must leave the pass inside one symbol period");
  end

  // Assertions
  pass_request_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_ready && sym_tag.kind == CK_KIND_DATA |-> !pending_q);

  pass_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !active_q);

  tracker_before_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_valid && active_q |-> !(trk_tag.pkt == tag_q.pkt && trk_tag.kind == tag_q.kind
      && trk_tag.index == tag_q.index));

  pass_starts_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_side.valid && out_side.count == '0 |-> !spare_valid_q && beat_count_q == '0);

  pass_gives_whole_symbol :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_side.valid && out_side.count == LAST_COUNT |=> !spare_valid_q && beat_count_q == '0);

  beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> !$isunknown(beat));

endmodule
