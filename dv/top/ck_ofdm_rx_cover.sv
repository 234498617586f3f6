// Receiver cover points

module ck_ofdm_rx_cover
  import ck_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_BUILD
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          enable,
    input logic                          draining,
    input logic                          seq_enable,
    input logic            [        2:0] seq_state,
    input logic                          seq_gain_frozen,
    input logic                          cur_pkt,
    input ck_ctx_slots_t                 ctx_slots,
    input logic                          seq_abort,
    input logic                          smp_valid,
    input ck_sample_pair_t               smp_data           [CFG.num_ant],
    input logic                          arm,
    input logic                          det_freeze,
    input logic                          det_false_trig,
    input logic            [        2:0] det_events_decided,
    input logic            [        2:0] det_events_leaving,
    input logic            [        1:0] det_abandon,
    input logic            [        1:0] det_plateau,
    input logic            [        2:0] det_state_start,
    input logic            [        2:0] det_state_mid,
    input logic                          fall_valid,
    input logic                          acq_valid,
    input logic signed     [ANGLE_W-1:0] acq_angle,
    input logic                          dec_valid,
    input logic                          dec_ok,
    input logic            [        2:0] dec_reason,
    input logic                          slip_ack,
    input logic                          slip_late,
    input logic                          win_valid,
    input logic                          win_first,
    input ck_tag_t                       win_tag,
    input logic                          pkt_done,
    input logic                          pkt_done_pkt,
    input logic                          beat_valid,
    input logic                          out_drop,
    input logic                          m_axis_tvalid,
    input logic                          m_axis_tready,
    input logic            [        2:0] m_axis_tuser,
    input logic                          regs_access,
    input logic                          regs_write,
    input logic                          regs_mapped,
    input logic                          regs_read_only,
    input logic                          regs_table_refused,
    input logic                          regs_commit,
    input logic                          regs_staged_ok,
    input logic                          regs_enable_refused,
    input logic            [        9:0] regs_status_event,
    input logic            [       11:0] regs_counter_event,
    input logic                          chest_done,
    input logic            [        1:0] chest_set
);

  localparam int unsigned NUM_ANT = CFG.num_ant;

  // Judge a stall this many cycles after it ends, since the drop it causes can come later
  localparam int unsigned STALL_SETTLE = 8;

  // Stall bounds of the interface specification, from any start
  localparam int unsigned STALL_BOUND_CP64 = 374;
  localparam int unsigned STALL_BOUND_CP128 = 438;

  // Coarse angles within an eighth of the unambiguous range of the wrap
  localparam int WRAP_EDGE = 28672;

  // An active antenna with under a sixteenth of the strongest one's input is dead
  localparam int unsigned DEAD_SHIFT = 4;

  localparam logic [2:0] SEQ_SEARCH = 3'd1;
  localparam logic [2:0] SEQ_ACQUIRE = 3'd2;
  localparam logic [2:0] SEQ_FINE = 3'd3;
  localparam logic [2:0] SEQ_RUN = 3'd4;

  localparam logic [2:0] DET_FALL = 3'd3;

  localparam logic [2:0] REASON_LATE = 3'd1;
  localparam logic [2:0] REASON_NO_PATH = 3'd2;
  localparam logic [2:0] REASON_POLARITY = 3'd3;
  localparam logic [2:0] REASON_WEAK = 3'd4;

  typedef enum int {
    PACKET_CP64,
    PACKET_CP128,
    SYNC_FAIL_LATE,
    SYNC_FAIL_NO_PATH,
    SYNC_FAIL_POLARITY,
    SYNC_FAIL_WEAK,
    FALSE_TRIGGER_PLATEAU,
    FALSE_TRIGGER_CONFIRM,
    FALSE_TRIGGER_FALL_TIMEOUT,
    DETECTOR_EMPTIED,
    COARSE_POSITIVE,
    COARSE_NEGATIVE,
    COARSE_EDGE_POSITIVE,
    COARSE_EDGE_NEGATIVE,
    SLIP_EARLY,
    SLIP_LATE,
    SLIP_WITH_CORRECTION,
    CORRECTIONS_NONE,
    CORRECTIONS_ONE,
    CORRECTIONS_SEVERAL,
    BACK_TO_BACK_SWITCH,
    BACK_TO_BACK_NEW_SETTINGS,
    TRIGGER_WITH_OWN_FALSE,
    OWED_RELEASE_DROPPED,
    FALSE_THEN_TRIGGER,
    STALL_AT_BOUND_CP64,
    STALL_AT_BOUND_CP128,
    DROP_STALL_CP64,
    DROP_STALL_CP128,
    DROP_DISABLE,
    DROP_RESET,
    DISABLE_IN_SEARCH,
    DISABLE_IN_ACQUISITION,
    DISABLE_IN_FINE_SEARCH,
    DISABLE_IN_RUN,
    ENABLE_DURING_DRAIN,
    DRAIN_BEAT_DISCARDED,
    RESET_IN_SEARCH,
    RESET_IN_ACQUISITION,
    RESET_IN_FINE_SEARCH,
    RESET_IN_RUN,
    STATUS_CFG_ERR,
    STATUS_SYNC_FAIL,
    STATUS_DROP,
    STATUS_FFT_OVF,
    STATUS_VALID_MISMATCH,
    STATUS_EARLY_END_LOST,
    STATUS_PKT_DONE,
    STATUS_FALSE_TRIG,
    STATUS_DETECT,
    STATUS_ALIGN_OVERRUN,
    COUNT_DETECT,
    COUNT_FALSE_TRIG,
    COUNT_SYNC_FAIL,
    COUNT_PACKET,
    COUNT_DROP,
    COUNT_MISMATCH,
    COUNT_ALIGN_OVERRUN,
    COUNT_SATURATED_ANT0,
    COUNT_SATURATED_ANT1,
    COUNT_SATURATED_ANT2,
    COUNT_SATURATED_ANT3,
    APB_ERR_UNMAPPED,
    APB_ERR_READ_ONLY,
    APB_ERR_TABLE_ENABLED,
    APB_ERR_TABLE_DRAINING,
    COMMIT_REFUSED,
    ENABLE_REFUSED,
    MASK_FOUR,
    MASK_THREE,
    MASK_TWO,
    MASK_ONE,
    DEAD_ANTENNA_ACTIVE,
    SMOOTH_SET0,
    SMOOTH_SET1,
    SMOOTH_SET2,
    NUM_POINTS
  } point_e;

  logic            [NUM_POINTS-1:0] hit;
  logic            [NUM_POINTS-1:0] applies;
  int unsigned                      hits             [NUM_POINTS];

  // Testbench state behind the points
  logic                             seen_reset;
  logic                             was_running;
  logic                             prev_enable;
  logic            [           2:0] prev_state;
  logic                             prev_arm;
  logic                             abandoned_in_pair;
  logic                             stream_open;
  logic            [           1:0] framing;
  logic            [     VER_W-1:0] last_ver         [         2];
  int unsigned                      ver_changes      [         2];
  int unsigned                      stall_run;
  logic                             stall_seen_valid;
  logic                             stall_dropped;
  logic                             stall_cp_long;
  logic                             measuring;
  int unsigned                      bound_pending;
  logic                             bound_cp_long;
  int unsigned                      since_stall;
  logic            [           1:0] switch_delay;
  longint unsigned                  energy           [   NUM_ANT];

  logic                             counting;
  logic                             reset_arrives;
  logic            [NUM_POINTS-1:0] reset_points;
  logic            [NUM_POINTS-1:0] counted;
  logic                             beat_taken;
  logic                             window_start;
  logic                             passed;
  logic                             passed_cp_long;
  logic            [   MAX_ANT-1:0] passed_mask;
  logic                             version_moved;
  logic                             stall_ends;
  logic                             stall_drop;
  int unsigned                      stall_bound;
  logic                             dead_active;
  logic            [           1:0] abandon_plateau;
  logic            [           1:0] abandon_confirm;
  logic            [           1:0] abandon_timeout;
  logic                             search_trigger;
  logic                             table_refusal;

  // Take the magnitude sum of one sample pair
  function automatic longint unsigned pair_level(input ck_sample_pair_t pair);
    longint unsigned level;
    longint part;
    level = 0;
    for (int s = 0; s < 2; s++) begin
      part = longint'(pair[s].re);
      level += part < 0 ? -part : part;
      part = longint'(pair[s].im);
      level += part < 0 ? -part : part;
    end
    return level;
  endfunction

  // Count the antennas of a mask
  function automatic int unsigned antennas(input logic [MAX_ANT-1:0] mask);
    int unsigned count;
    count = 0;
    for (int a = 0; a < MAX_ANT; a++) count += mask[a];
    return count;
  endfunction

  // Mark the points that exist in this build
  always_comb begin
    applies = '1;
    applies[COUNT_SATURATED_ANT1] = NUM_ANT > 1;
    applies[COUNT_SATURATED_ANT2] = NUM_ANT > 2;
    applies[COUNT_SATURATED_ANT3] = NUM_ANT > 3;
    applies[MASK_FOUR] = NUM_ANT > 3;
    applies[MASK_THREE] = NUM_ANT > 2;
    applies[MASK_TWO] = NUM_ANT > 1;
    applies[MASK_ONE] = NUM_ANT > 1;
    applies[DEAD_ANTENNA_ACTIVE] = NUM_ANT > 1;
  end

  // Classify the detector's abandoned triggers by sample
  always_comb begin
    abandon_plateau = '0;
    abandon_confirm = '0;
    abandon_timeout = '0;
    for (int j = 0; j < 2; j++) begin
      if (det_abandon[j]) begin
        if ((j == 0 ? det_state_start : det_state_mid) == DET_FALL) begin
          abandon_timeout[j] = 1'b1;
        end else if (!det_plateau[j]) begin
          abandon_plateau[j] = 1'b1;
        end else begin
          abandon_confirm[j] = 1'b1;
        end
      end
    end
  end

  // Judge the strongest and weakest active antenna of the acquisition
  always_comb begin
    longint unsigned strongest;
    strongest   = 0;
    dead_active = 1'b0;
    for (int a = 0; a < NUM_ANT; a++) begin
      if (passed_mask[a] && energy[a] > strongest) strongest = energy[a];
    end
    for (int a = 0; a < NUM_ANT; a++) begin
      if (passed_mask[a] && (energy[a] << DEAD_SHIFT) < strongest) dead_active = 1'b1;
    end
  end

  // Derive the events of this cycle
  assign counting = rst_n && seen_reset;
  assign reset_arrives = !rst_n && seen_reset && was_running;
  assign beat_taken = m_axis_tvalid && m_axis_tready;
  assign window_start = win_valid && win_first;
  assign search_trigger = seq_enable && seq_state == SEQ_SEARCH && det_freeze;
  assign table_refusal = regs_access && regs_write && regs_mapped && regs_table_refused;
  assign passed = dec_valid && dec_ok;
  assign passed_cp_long = ctx_slots[cur_pkt].cp_long;
  assign passed_mask = ctx_slots[cur_pkt].ant_mask;
  assign version_moved = window_start && win_tag.kind != CK_KIND_LS1 &&
      win_tag.nco_ver != last_ver[win_tag.pkt];
  assign stall_bound = stall_cp_long ? STALL_BOUND_CP128 : STALL_BOUND_CP64;
  assign stall_ends = m_axis_tready && stall_run >= stall_bound && stall_seen_valid && !stall_dropped;
  assign stall_drop = out_drop && (stall_run != 0 || since_stall < STALL_SETTLE);

  // Decide every point
  always_comb begin
    hit = '0;

    // Packets and decisions
    hit[PACKET_CP64] = passed && !passed_cp_long;
    hit[PACKET_CP128] = passed && passed_cp_long;
    hit[SYNC_FAIL_LATE] = dec_valid && dec_reason == REASON_LATE;
    hit[SYNC_FAIL_NO_PATH] = dec_valid && dec_reason == REASON_NO_PATH;
    hit[SYNC_FAIL_POLARITY] = dec_valid && dec_reason == REASON_POLARITY;
    hit[SYNC_FAIL_WEAK] = dec_valid && dec_reason == REASON_WEAK;

    // Detector outcomes
    hit[FALSE_TRIGGER_PLATEAU] = |abandon_plateau;
    hit[FALSE_TRIGGER_CONFIRM] = |abandon_confirm;
    hit[FALSE_TRIGGER_FALL_TIMEOUT] = |abandon_timeout;
    hit[DETECTOR_EMPTIED] = prev_arm && !arm && (|det_events_decided || |det_events_leaving);
    hit[COARSE_POSITIVE] = acq_valid && acq_angle > 0;
    hit[COARSE_NEGATIVE] = acq_valid && acq_angle < 0;
    hit[COARSE_EDGE_POSITIVE] = acq_valid && int'(acq_angle) >= WRAP_EDGE;
    hit[COARSE_EDGE_NEGATIVE] = acq_valid && int'(acq_angle) <= -WRAP_EDGE;

    // Slips and corrections
    hit[SLIP_EARLY] = slip_ack && !slip_late;
    hit[SLIP_LATE] = slip_ack && slip_late;
    hit[SLIP_WITH_CORRECTION] = version_moved && win_tag.slip;
    if (window_start && win_tag.last) begin
      case (ver_changes[win_tag.pkt] + int'(version_moved))
        0: hit[CORRECTIONS_NONE] = 1'b1;
        1: hit[CORRECTIONS_ONE] = 1'b1;
        default: hit[CORRECTIONS_SEVERAL] = 1'b1;
      endcase
    end

    // Back-to-back packets
    hit[BACK_TO_BACK_SWITCH] = det_freeze && |framing;
    hit[BACK_TO_BACK_NEW_SETTINGS] = switch_delay[1] && ctx_slots[0] != ctx_slots[1];

    // Triggers and false triggers in one pair
    hit[TRIGGER_WITH_OWN_FALSE] = search_trigger && det_false_trig;
    hit[OWED_RELEASE_DROPPED] = search_trigger && seq_gain_frozen && abandoned_in_pair;
    hit[FALSE_THEN_TRIGGER] = seq_enable && seq_state == SEQ_ACQUIRE && det_false_trig && det_freeze;

    // Stalls and drops
    hit[STALL_AT_BOUND_CP64] = bound_pending == 1 && !out_drop && !bound_cp_long;
    hit[STALL_AT_BOUND_CP128] = bound_pending == 1 && !out_drop && bound_cp_long;
    hit[DROP_STALL_CP64] = stall_drop && !stall_cp_long;
    hit[DROP_STALL_CP128] = stall_drop && stall_cp_long;
    hit[DROP_DISABLE] = prev_enable && !enable && stream_open;
    hit[DROP_RESET] = reset_arrives && stream_open;

    // Sequencer state at a disable or a reset
    if (prev_enable && !enable) begin
      hit[DISABLE_IN_SEARCH] = prev_state == SEQ_SEARCH;
      hit[DISABLE_IN_ACQUISITION] = prev_state == SEQ_ACQUIRE;
      hit[DISABLE_IN_FINE_SEARCH] = prev_state == SEQ_FINE;
      hit[DISABLE_IN_RUN] = prev_state == SEQ_RUN;
    end

    // Drain after a disable
    hit[ENABLE_DURING_DRAIN]  = !prev_enable && enable && draining;
    hit[DRAIN_BEAT_DISCARDED] = beat_valid && draining;

    if (reset_arrives) begin
      hit[RESET_IN_SEARCH] = prev_state == SEQ_SEARCH;
      hit[RESET_IN_ACQUISITION] = prev_state == SEQ_ACQUIRE;
      hit[RESET_IN_FINE_SEARCH] = prev_state == SEQ_FINE;
      hit[RESET_IN_RUN] = prev_state == SEQ_RUN;
    end

    // Status bits and counters
    for (int b = 0; b < 10; b++) hit[STATUS_CFG_ERR+b] = regs_status_event[b];
    for (int n = 0; n < 7; n++) hit[COUNT_DETECT+n] = regs_counter_event[n];
    for (int a = 0; a < MAX_ANT; a++) hit[COUNT_SATURATED_ANT0+a] = regs_counter_event[8+a];

    // Register errors
    hit[APB_ERR_UNMAPPED] = regs_access && !regs_mapped;
    hit[APB_ERR_READ_ONLY] = regs_access && regs_write && regs_mapped && regs_read_only;
    hit[APB_ERR_TABLE_ENABLED] = table_refusal && enable;
    hit[APB_ERR_TABLE_DRAINING] = table_refusal && !enable && draining;
    hit[COMMIT_REFUSED] = regs_commit && !regs_staged_ok;
    hit[ENABLE_REFUSED] = regs_enable_refused;

    // Antenna masks and a dead antenna
    hit[MASK_FOUR] = passed && antennas(passed_mask) == 4;
    hit[MASK_THREE] = passed && antennas(passed_mask) == 3;
    hit[MASK_TWO] = passed && antennas(passed_mask) == 2;
    hit[MASK_ONE] = passed && antennas(passed_mask) == 1 && NUM_ANT > 1;
    hit[DEAD_ANTENNA_ACTIVE] = passed && dead_active;

    // Smoothing set of each estimate
    hit[SMOOTH_SET0] = chest_done && chest_set == 2'd0;
    hit[SMOOTH_SET1] = chest_done && chest_set == 2'd1;
    hit[SMOOTH_SET2] = chest_done && chest_set == 2'd2;

    hit &= applies;
  end

  // Follow resets, enable and the sequencer
  initial begin
    seen_reset  = 1'b0;
    was_running = 1'b0;
    for (int p = 0; p < NUM_POINTS; p++) hits[p] = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) seen_reset <= 1'b1;
    was_running <= rst_n && seen_reset;
    prev_enable <= rst_n && enable;
    prev_state  <= seq_state;
    prev_arm    <= rst_n && arm;
    abandoned_in_pair <= rst_n && search_trigger && det_false_trig;
  end

  // Track the output stream and stalls
  always @(posedge clk) begin
    if (!rst_n) begin
      stream_open <= 1'b0;
      stall_run <= 0;
      stall_seen_valid <= 1'b0;
      stall_dropped <= 1'b0;
      stall_cp_long <= 1'b0;
      bound_pending <= 0;
      bound_cp_long <= 1'b0;
      since_stall <= STALL_SETTLE;
    end else begin
      if (stall_ends) begin
        bound_pending <= STALL_SETTLE;
        bound_cp_long <= stall_cp_long;
      end else if (out_drop) begin
        bound_pending <= 0;
      end else if (bound_pending != 0) begin
        bound_pending <= bound_pending - 1;
      end
      if (stall_run != 0 && m_axis_tready) begin
        since_stall <= 0;
      end else if (since_stall < STALL_SETTLE) begin
        since_stall <= since_stall + 1;
      end
      if (beat_taken && m_axis_tuser[0]) stream_open <= 1'b1;
      if (beat_taken && (m_axis_tuser[1] || m_axis_tuser[2])) stream_open <= 1'b0;
      if (passed) stall_cp_long <= passed_cp_long;
      if (m_axis_tready) begin
        stall_run <= 0;
        stall_seen_valid <= 1'b0;
        stall_dropped <= 1'b0;
      end else begin
        stall_run <= stall_run + 1;
        if (m_axis_tvalid) stall_seen_valid <= 1'b1;
        if (out_drop) stall_dropped <= 1'b1;
      end
    end
  end

  // Track the packets being framed and their NCO versions
  always @(posedge clk) begin
    switch_delay <= {switch_delay[0], rst_n && det_freeze && |framing};
    if (!rst_n || seq_abort) begin
      framing <= '0;
    end else begin
      if (pkt_done) framing[pkt_done_pkt] <= 1'b0;
      if (passed) framing[cur_pkt] <= 1'b1;
    end
    if (window_start) begin
      last_ver[win_tag.pkt] <= win_tag.nco_ver;
      if (win_tag.kind == CK_KIND_LS1) begin
        ver_changes[win_tag.pkt] <= 0;
      end else if (version_moved) begin
        ver_changes[win_tag.pkt] <= ver_changes[win_tag.pkt] + 1;
      end
    end
  end

  // Measure each antenna's input from the trigger to the plateau fall
  always @(posedge clk) begin
    if (!rst_n) begin
      measuring <= 1'b0;
    end else if (det_freeze) begin
      measuring <= 1'b1;
      for (int a = 0; a < NUM_ANT; a++) energy[a] <= 0;
    end else if (fall_valid || seq_abort) begin
      measuring <= 1'b0;
    end else if (measuring && smp_valid) begin
      for (int a = 0; a < NUM_ANT; a++) energy[a] <= energy[a] + pair_level(smp_data[a]);
    end
  end

  // Count the hits
  // In the cycle that sees a reset arrive only the reset points count, because
  // every other event reads the cleared design.
  always_comb begin
    reset_points = '0;
    reset_points[DROP_RESET] = 1'b1;
    for (int p = RESET_IN_SEARCH; p <= RESET_IN_RUN; p++) reset_points[p] = 1'b1;
    counted = counting ? hit : reset_arrives ? hit & reset_points : '0;
  end

  always @(posedge clk) begin
    for (int p = 0; p < NUM_POINTS; p++) begin
      if (counted[p]) hits[p] <= hits[p] + 1;
    end
  end

  // Write the hit counts at the end of the run
  // Every simulator runs final blocks, so the merge reads the same file from both.
  final begin
    string folder;
    int file;
    int reached;
    point_e point;
    reached = 0;
    file = 0;
    if ($value$plusargs("top_dir=%s", folder)) begin
      file = $fopen({folder, "/cover_points.txt"}, "w");
    end
    if (file != 0) $fdisplay(file, "# cover points of ck_ofdm_rx, %0d antennas", NUM_ANT);
    for (int p = 0; p < NUM_POINTS; p++) begin
      if (applies[p]) begin
        point = point_e'(p);
        if (file != 0) $fdisplay(file, "%s %0d", point.name(), hits[p]);
        reached += hits[p] != 0;
      end
    end
    if (file != 0) $fclose(file);
    $display("cover: %0d of %0d points hit in this run, %0d antennas", reached,
             $countones(applies), NUM_ANT);
  end

  // Cover every point
  for (genvar p = 0; p < NUM_POINTS; p++) begin : g_point
    cover_hit :
    cover property (@(posedge clk) counted[p]);
  end

endmodule

bind ck_ofdm_rx ck_ofdm_rx_cover #(
    .CFG(CFG)
) u_cover (
    .clk                (clk),
    .rst_n              (rst_n),
    .enable             (enable),
    .draining           (draining),
    .seq_enable         (seq_enable),
    .seq_state          (seq_state),
    .seq_gain_frozen    (u_rx_ctrl.gain_frozen_q),
    .cur_pkt            (cur_pkt),
    .ctx_slots          (ctx_slots),
    .seq_abort          (seq_abort),
    .smp_valid          (smp_valid),
    .smp_data           (smp_data),
    .arm                (arm),
    .det_freeze         (det_freeze),
    .det_false_trig     (det_false_trig),
    .det_events_decided ({u_detect.trigger_q, u_detect.abandon_q, u_detect.fall_q}),
    .det_events_leaving ({u_detect.freeze_out_q, u_detect.false_out_q, u_detect.fall_out_q}),
    .det_abandon        (u_detect.u_ctrl.abandon),
    .det_plateau        (u_detect.u_ctrl.plat),
    .det_state_start    (u_detect.u_ctrl.view_start.state),
    .det_state_mid      (u_detect.u_ctrl.view_mid.state),
    .fall_valid         (fall_valid),
    .acq_valid          (acq_valid),
    .acq_angle          (acq_angle),
    .dec_valid          (dec_valid),
    .dec_ok             (dec_ok),
    .dec_reason         (dec_reason),
    .slip_ack           (slip_ack),
    .slip_late          (slip_ack_req.late),
    .win_valid          (win_valid),
    .win_first          (win_first),
    .win_tag            (win_tag),
    .pkt_done           (pkt_done),
    .pkt_done_pkt       (pkt_done_pkt),
    .beat_valid         (beat_valid),
    .out_drop           (out_drop),
    .m_axis_tvalid      (m_axis_tvalid),
    .m_axis_tready      (m_axis_tready),
    .m_axis_tuser       (m_axis_tuser),
    .regs_access        (u_regs.access),
    .regs_write         (u_regs.apb_req.pwrite),
    .regs_mapped        (u_regs.mapped),
    .regs_read_only     (u_regs.read_only),
    .regs_table_refused (u_regs.table_refused),
    .regs_commit        (u_regs.u_settings.commit_request),
    .regs_staged_ok     (u_regs.u_settings.staged_ok),
    .regs_enable_refused(u_regs.u_settings.enable_request && !u_regs.pilots_ok),
    .regs_status_event  (u_regs.u_report.status_event),
    .regs_counter_event (12'(u_regs.u_report.counter_event)),
    .chest_done         (chest_done),
    .chest_set          (2'(chest_set))
);
