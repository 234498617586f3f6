// Symbol buffer proof harness

module ck_out_buffer_formal
  import ck_pkg::*;
#(
    parameter int unsigned PROGRESS_BOUND = 2 * BEATS_PER_SYMBOL + 1
) (
    input logic          clk,
    input logic          rst_n,
    input logic          enable,
    input logic          beat_valid,
    input ck_axis_beat_t beat,
    input logic          beat_pkt,
    input logic          m_axis_tready,
    input logic          track_pick
);

  localparam int unsigned SYMBOL_BEATS = BEATS_PER_SYMBOL;
  localparam int unsigned DEPTH = 2 * SYMBOL_BEATS;
  localparam int unsigned DATA_W = $bits(ck_beat_data_t);
  localparam int unsigned OFFSET_W = $clog2(SYMBOL_BEATS + 1);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 8);
  localparam int unsigned RUN_W = $clog2(PROGRESS_BOUND + 2);
  localparam logic [COUNT_W-1:0] OUTSTANDING_MAX = COUNT_W'(DEPTH + 3);

  logic m_axis_tvalid;
  logic [DATA_W-1:0] m_axis_tdata;
  logic m_axis_tlast;
  logic [2:0] m_axis_tuser;
  logic drop;
  logic early_end_lost;

  ck_out_buffer u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .beat_valid    (beat_valid),
      .beat          (beat),
      .beat_pkt      (beat_pkt),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .drop          (drop),
      .early_end_lost(early_end_lost)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Upstream packet framing
  logic up_open;
  logic up_aborted;
  logic up_serial;
  logic [OFFSET_W-1:0] up_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_open <= 1'b0;
      up_aborted <= 1'b0;
      up_serial <= 1'b0;
      up_count <= '0;
    end else begin
      if (beat_valid) begin
        if (beat.last) begin
          up_count <= '0;
        end else if (beat.user.pkt_first) begin
          up_count <= OFFSET_W'(1);
        end else begin
          up_count <= up_count + 1'b1;
        end
        if (beat.user.pkt_first) begin
          up_serial <= !up_serial;
        end
        up_open <= !beat.user.pkt_last;
        up_aborted <= 1'b0;
      end
      if (!enable && (up_open || (beat_valid && !beat.user.pkt_last))) begin
        up_aborted <= 1'b1;
      end
    end
  end

  // Constrain beats to whole symbols of whole packets
  always_comb begin
    if (started && rst_n && beat_valid) begin
      assume (beat.user.pkt_first || up_open);
      assume (!beat.user.pkt_first || !up_open || up_aborted);
      assume (beat.last == (beat.user.pkt_first ? SYMBOL_BEATS == 1 : up_count == SYMBOL_BEATS - 1));
      assume (!beat.user.pkt_last || beat.last);
      assume (beat_pkt == (beat.user.pkt_first ? !up_serial : up_serial));
    end
  end

  // Hold the previous cycle's beat until its drop strobe is known
  logic prev_here;
  logic prev_enable;
  logic prev_pick;
  ck_axis_beat_t prev_beat;
  logic open_before_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_here <= 1'b0;
      prev_enable <= 1'b0;
      prev_pick <= 1'b0;
      prev_beat <= '0;
    end else begin
      prev_here <= beat_valid && enable;
      prev_enable <= enable;
      prev_pick <= track_pick;
      prev_beat <= beat;
    end
  end

  // Retire the previous beat
  logic prev_starts;
  logic prev_packet_beat;
  logic prev_dropped;
  logic prev_accepted;
  logic prev_commit;
  logic prev_end_early;
  logic open_after_prev;

  assign prev_starts = prev_here && !open_before_prev && prev_beat.user.pkt_first;
  assign prev_packet_beat = (prev_here && open_before_prev) || prev_starts;
  assign prev_dropped = prev_packet_beat && drop;
  assign prev_accepted = prev_packet_beat && !drop;
  assign prev_commit = prev_accepted && prev_beat.last;
  assign prev_end_early = prev_dropped || (!prev_enable && open_before_prev);
  assign open_after_prev = prev_end_early ? 1'b0
      : (prev_accepted && prev_beat.user.pkt_last) ? 1'b0
      : prev_starts ? 1'b1 : open_before_prev;

  // Count beats held by the unit
  logic pop;
  logic [COUNT_W-1:0] outstanding;
  logic [OFFSET_W-1:0] partial;
  logic packet_committed;

  assign pop = m_axis_tvalid && m_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_before_prev <= 1'b0;
      outstanding <= '0;
      partial <= '0;
      packet_committed <= 1'b0;
    end else begin
      open_before_prev <= open_after_prev;
      outstanding <= outstanding + COUNT_W'(prev_accepted) - COUNT_W'(pop)
          - (prev_end_early ? COUNT_W'(partial) : '0);
      if (prev_end_early || prev_commit) begin
        partial <= '0;
      end else if (prev_accepted) begin
        partial <= partial + 1'b1;
      end
      if (prev_end_early || (prev_accepted && prev_beat.user.pkt_last) || prev_starts) begin
        packet_committed <= 1'b0;
      end
      if (prev_commit && !prev_beat.user.pkt_last) begin
        packet_committed <= 1'b1;
      end
    end
  end

  // Follow one tracked beat from admission to departure
  typedef enum logic [1:0] {
    TRACK_IDLE,
    TRACK_PARTIAL,
    TRACK_COMMITTED
  } track_state_e;

  track_state_e track_state;
  ck_axis_beat_t track_beat;
  logic [COUNT_W-1:0] ahead;
  logic track_newest;
  logic track_packet_open;
  logic track_presented;
  logic track_mark;
  logic [RUN_W-1:0] ready_run;

  logic track_start;
  logic track_at_head;
  logic track_leaves;
  logic mark_due;
  logic track_mark_now;

  assign track_start = track_state == TRACK_IDLE && prev_accepted && prev_pick;
  assign track_at_head = track_state != TRACK_IDLE && ahead == '0 && m_axis_tvalid;
  assign track_leaves = track_at_head && m_axis_tready;
  assign mark_due = prev_end_early && track_state == TRACK_COMMITTED && track_newest
      && track_packet_open && !track_presented;
  assign track_mark_now = track_mark || mark_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_state <= TRACK_IDLE;
      track_beat <= '0;
      ahead <= '0;
      track_newest <= 1'b0;
      track_packet_open <= 1'b0;
      track_presented <= 1'b0;
      track_mark <= 1'b0;
      ready_run <= '0;
    end else begin
      if (track_start) begin
        track_state <= prev_beat.last ? TRACK_COMMITTED : TRACK_PARTIAL;
        track_beat <= prev_beat;
        ahead <= outstanding - COUNT_W'(pop);
        track_newest <= prev_beat.last;
        track_packet_open <= !prev_beat.user.pkt_last;
        track_presented <= 1'b0;
        track_mark <= 1'b0;
        ready_run <= '0;
      end else if (track_state != TRACK_IDLE) begin
        if (pop && ahead != '0) begin
          ahead <= ahead - 1'b1;
        end
        if (track_state == TRACK_PARTIAL && prev_end_early) begin
          track_state <= TRACK_IDLE;
        end else if (track_state == TRACK_PARTIAL && prev_commit) begin
          track_state <= TRACK_COMMITTED;
        end else if (track_state == TRACK_COMMITTED && prev_commit) begin
          track_newest <= 1'b0;
        end
        if (prev_end_early || (prev_accepted && prev_beat.user.pkt_last)) begin
          track_packet_open <= 1'b0;
        end
        if (track_at_head) begin
          track_presented <= 1'b1;
        end
        track_mark <= track_mark_now;
        if (track_state == TRACK_COMMITTED && m_axis_tready) begin
          ready_run <= ready_run + 1'b1;
        end else begin
          ready_run <= '0;
        end
        if (track_leaves) begin
          track_state <= TRACK_IDLE;
        end
      end
    end
  end

  // Hold the previous output cycle
  logic out_valid_q;
  logic out_ready_q;
  logic [DATA_W-1:0] out_data_q;
  logic out_last_q;
  logic [2:0] out_user_q;
  logic out_reset_q;

  always_ff @(posedge clk) begin
    out_valid_q <= m_axis_tvalid;
    out_ready_q <= m_axis_tready;
    out_data_q <= m_axis_tdata;
    out_last_q <= m_axis_tlast;
    out_user_q <= m_axis_tuser;
    out_reset_q <= !rst_n || !started;
  end

  // Stream properties
  always_comb begin
    if (started && rst_n) begin
      stream_stable : assert (out_reset_q || !out_valid_q || out_ready_q
          || (m_axis_tvalid && m_axis_tdata == out_data_q && m_axis_tlast == out_last_q
              && m_axis_tuser == out_user_q));
      no_valid_after_reset : assert (!out_reset_q || !m_axis_tvalid);
      no_invented_beat : assert (!pop || outstanding != '0);
      presented_whole : assert (!m_axis_tvalid || outstanding > COUNT_W'(partial));
      outstanding_bound : assert (outstanding <= OUTSTANDING_MAX);
      drop_when_full : assert (!drop || (prev_packet_beat && outstanding >= COUNT_W'(DEPTH)));
    end
  end

  // Tracked beat properties
  always_comb begin
    if (started && rst_n) begin
      track_whole : assert (!track_at_head || track_state == TRACK_COMMITTED);
      track_payload : assert (!track_at_head || (m_axis_tdata == track_beat.data
          && m_axis_tlast == track_beat.last
          && m_axis_tuser[1:0] == {track_beat.user.pkt_last, track_beat.user.pkt_first}));
      track_early_end : assert (!track_at_head || m_axis_tuser[2] == track_mark_now);
      track_progress : assert (track_state != TRACK_COMMITTED || ready_run <= RUN_W'(PROGRESS_BOUND));
    end
  end

  // Early-end report properties
  always_comb begin
    if (started && rst_n) begin
      lost_only_at_end : assert (!early_end_lost || prev_end_early);
      lost_without_commit : assert (!prev_end_early || (open_before_prev && packet_committed)
          || early_end_lost);
      lost_when_presented : assert (!(prev_end_early && track_state == TRACK_COMMITTED && track_newest
          && track_packet_open) || early_end_lost == track_presented);
    end
  end

endmodule
