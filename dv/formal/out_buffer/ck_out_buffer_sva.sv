// Symbol buffer stream checker

module ck_out_buffer_sva
  import ck_pkg::*;
#(
    parameter int unsigned SYMBOL_BEATS = BEATS_PER_SYMBOL,
    parameter int unsigned PROGRESS_BOUND = 2 * SYMBOL_BEATS + 1,
    parameter int unsigned PICK_ONE_IN = 8
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              enable,
    input logic                              beat_valid,
    input ck_axis_beat_t                     beat,
    input logic                              m_axis_tvalid,
    input logic                              m_axis_tready,
    input logic [$bits(ck_beat_data_t)-1:0]  m_axis_tdata,
    input logic                              m_axis_tlast,
    input logic [$bits(ck_beat_user_t)-1:0]  m_axis_tuser,
    input logic                              drop,
    input logic                              early_end_lost
);

  localparam int unsigned DEPTH = 2 * SYMBOL_BEATS;
  localparam int unsigned OFFSET_W = $clog2(SYMBOL_BEATS + 1);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 8);
  localparam logic [COUNT_W-1:0] OUTSTANDING_MAX = COUNT_W'(DEPTH + 3);

  // Hold the previous cycle's beat until its drop strobe is known
  logic prev_here;
  logic prev_enable;
  ck_axis_beat_t prev_beat;
  logic open_before_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_here <= 1'b0;
      prev_enable <= 1'b0;
      prev_beat <= '0;
    end else begin
      prev_here <= beat_valid && enable;
      prev_enable <= enable;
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

  // Pick a beat to follow now and then
  logic pick;

  always_ff @(posedge clk) begin
    pick <= $urandom_range(PICK_ONE_IN - 1) == 0;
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

  logic track_start;
  logic track_at_head;
  logic track_leaves;
  logic mark_due;
  logic track_mark_now;

  assign track_start = track_state == TRACK_IDLE && prev_accepted && pick;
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
    end else begin
      if (track_start) begin
        track_state <= prev_beat.last ? TRACK_COMMITTED : TRACK_PARTIAL;
        track_beat <= prev_beat;
        ahead <= outstanding - COUNT_W'(pop);
        track_newest <= prev_beat.last;
        track_packet_open <= !prev_beat.user.pkt_last;
        track_presented <= 1'b0;
        track_mark <= 1'b0;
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
        if (track_leaves) begin
          track_state <= TRACK_IDLE;
        end
      end
    end
  end

  // Count what the properties have seen
  int unsigned tracked_departures = 0;
  int unsigned marks_seen = 0;
  int unsigned drops_seen = 0;
  int unsigned lost_seen = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      tracked_departures <= tracked_departures + 32'(track_leaves);
      marks_seen <= marks_seen + 32'(pop && m_axis_tuser[2]);
      drops_seen <= drops_seen + 32'(drop);
      lost_seen <= lost_seen + 32'(early_end_lost);
    end
  end

  // Stream properties
  stream_stable : assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(m_axis_tdata)
        && $stable(m_axis_tlast) && $stable(m_axis_tuser))
  else $error("ck_out_buffer_sva: payload changed while stalled");

  no_valid_after_reset : assert property (@(posedge clk)
    !rst_n |=> !m_axis_tvalid)
  else $error("ck_out_buffer_sva: tvalid in or just after reset");

  no_invented_beat : assert property (@(posedge clk) disable iff (!rst_n)
    pop |-> outstanding != '0)
  else $error("ck_out_buffer_sva: a beat left that was never admitted");

  presented_whole : assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid |-> outstanding > COUNT_W'(partial))
  else $error("ck_out_buffer_sva: a beat of an uncommitted symbol was presented");

  outstanding_bound : assert property (@(posedge clk) disable iff (!rst_n)
    outstanding <= OUTSTANDING_MAX)
  else $error("ck_out_buffer_sva: %0d beats outstanding", $sampled(outstanding));

  drop_when_full : assert property (@(posedge clk) disable iff (!rst_n)
    drop |-> prev_packet_beat && outstanding >= COUNT_W'(DEPTH))
  else $error("ck_out_buffer_sva: drop with %0d beats outstanding", $sampled(outstanding));

  // Tracked beat properties
  track_whole : assert property (@(posedge clk) disable iff (!rst_n)
    track_at_head |-> track_state == TRACK_COMMITTED)
  else $error("ck_out_buffer_sva: tracked beat presented before its symbol was committed");

  track_payload : assert property (@(posedge clk) disable iff (!rst_n)
    track_at_head |-> m_axis_tdata == track_beat.data && m_axis_tlast == track_beat.last
        && m_axis_tuser[1:0] == {track_beat.user.pkt_last, track_beat.user.pkt_first})
  else $error("ck_out_buffer_sva: tracked beat lost, duplicated or reordered");

  track_early_end : assert property (@(posedge clk) disable iff (!rst_n)
    track_at_head |-> m_axis_tuser[2] == track_mark_now)
  else $error("ck_out_buffer_sva: early-end mark %0b, expected %0b", $sampled(m_axis_tuser[2]),
      $sampled(track_mark_now));

  track_progress : assert property (@(posedge clk) disable iff (!rst_n)
    (track_state == TRACK_COMMITTED && m_axis_tready) [* PROGRESS_BOUND + 1]
        |=> track_state != TRACK_COMMITTED)
  else $error("ck_out_buffer_sva: committed beat held past %0d ready cycles", PROGRESS_BOUND);

  // Early-end report properties
  lost_only_at_end : assert property (@(posedge clk) disable iff (!rst_n)
    early_end_lost |-> prev_end_early)
  else $error("ck_out_buffer_sva: early_end_lost without an early end");

  lost_without_commit : assert property (@(posedge clk) disable iff (!rst_n)
    prev_end_early && !(open_before_prev && packet_committed) |-> early_end_lost)
  else $error("ck_out_buffer_sva: early end without a committed symbol not reported");

  lost_when_presented : assert property (@(posedge clk) disable iff (!rst_n)
    prev_end_early && track_state == TRACK_COMMITTED && track_newest && track_packet_open
        |-> early_end_lost == track_presented)
  else $error("ck_out_buffer_sva: early_end_lost %0b with the newest beat presented %0b",
      $sampled(early_end_lost), $sampled(track_presented));

endmodule
