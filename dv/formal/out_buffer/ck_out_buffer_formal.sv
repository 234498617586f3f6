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

  // Pick the tracked beat with the previous cycle's beat
  logic pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick <= 1'b0;
    end else begin
      pick <= track_pick;
    end
  end

  // Follow the beats as the checker does
  `include "ck_out_buffer_track.svh"

  // Count ready cycles of the committed tracked beat
  logic [RUN_W-1:0] ready_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_run <= '0;
    end else if (track_start) begin
      ready_run <= '0;
    end else if (track_state != TRACK_IDLE) begin
      if (track_state == TRACK_COMMITTED && m_axis_tready) begin
        ready_run <= ready_run + 1'b1;
      end else begin
        ready_run <= '0;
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
  // The proof front end reads immediate assertions only, so the checker states these again in SVA.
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
