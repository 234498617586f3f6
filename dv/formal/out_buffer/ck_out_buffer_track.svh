// Symbol buffer beat tracking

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
