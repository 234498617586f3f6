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

  // Pick a beat to follow now and then
  logic pick;

  always_ff @(posedge clk) begin
    pick <= $urandom_range(PICK_ONE_IN - 1) == 0;
  end

  // Follow the beats as the proof harness does
  `include "ck_out_buffer_track.svh"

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
  // The harness states these as immediate assertions, the only form the proof front end reads.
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
