// Framer expected windows

// Track which packets may still issue windows
// A final window that starts within six cycles of a decision for its packet
// bit was issued for the packet before it, so it leaves the new one live.
localparam logic [2:0] DECISION_TO_FIRST = 3'd6;

logic [1:0] live;
logic [1:0][2:0] since_decision;
logic decision;

assign decision = dec_valid && dec_ok && !seq_abort;

always_ff @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    live <= '0;
    since_decision <= '1;
  end else begin
    for (int p = 0; p < 2; p++) begin
      if (decision && dec_pkt == p[0]) begin
        since_decision[p] <= '0;
      end else if (since_decision[p] != '1) begin
        since_decision[p] <= since_decision[p] + 1'b1;
      end
      if (seq_abort) begin
        live[p] <= 1'b0;
      end else if (decision && dec_pkt == p[0]) begin
        live[p] <= 1'b1;
      end else if (win_first && win_tag.last && win_tag.pkt == p[0]
          && since_decision[p] >= DECISION_TO_FIRST) begin
        live[p] <= 1'b0;
      end
    end
  end
end

// Measure windows and their spacing
logic [COUNT_W-1:0] window_count;
logic [SINCE_W-1:0] since_first;
logic [SINCE_W-1:0] half_previous;
logic seen_first;

always_ff @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    window_count <= '0;
    since_first <= '0;
    half_previous <= '0;
    seen_first <= 1'b0;
  end else begin
    if (win_first) begin
      window_count <= COUNT_W'(1);
    end else if (win_valid && window_count != COUNT_W'(WINDOW)) begin
      window_count <= window_count + 1'b1;
    end else begin
      window_count <= '0;
    end
    if (win_first) begin
      since_first <= SINCE_W'(1);
      half_previous <= SINCE_W'(symbol_period(cp_long[win_tag.pkt]) >> 1);
      seen_first <= 1'b1;
    end else if (since_first != '1) begin
      since_first <= since_first + 1'b1;
    end
  end
end

// Count the windows issued for each packet
// Reads come in groups of WINDOW + 1 from the cycle after an issue, so a read
// group younger than four cycles is a window whose tag has not left yet. Its
// packet is unknown, so it counts for both packets.
localparam int unsigned WIN_W = SYM_CNT_W + 1;
localparam logic [WIN_W-1:0] SLIP_DISTANCE = WIN_W'(6);
localparam logic [WIN_W-1:0] MAX_SLIP_WIN = WIN_W'((1 << WIN_W) - 7);
localparam logic [2:0] DECISION_TO_TAG = 3'd3;
localparam logic [COUNT_W-1:0] TAG_READ = COUNT_W'(3);

logic [COUNT_W-1:0] read_phase;
logic read_recent;
logic read_start;
logic [1:0][WIN_W-1:0] seen;
logic [1:0][WIN_W:0] issued;
logic counted;

assign read_recent = buf_rd_en && read_phase <= TAG_READ;
assign read_start = buf_rd_en && read_phase == '0;
assign counted = win_first && since_decision[win_tag.pkt] >= DECISION_TO_TAG;

always_comb begin
  for (int p = 0; p < 2; p++) begin
    issued[p] = {1'b0, seen[p]} + (WIN_W + 1)'(read_recent);
  end
end

always_ff @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    read_phase <= '0;
  end else if (buf_rd_en) begin
    read_phase <= read_phase == COUNT_W'(WINDOW) ? '0 : read_phase + 1'b1;
  end
end

// Classify slip requests by the slip rule
logic [WIN_W-1:0] slip_target;
logic [WIN_W:0] slip_limit;
logic slip_accept;
logic [1:0] slip_waiting;

assign slip_target = slip_win + SLIP_DISTANCE;
assign slip_limit = (WIN_W + 1)'(num_data[slip_req.pkt]) + 1'b1;
assign slip_accept = slip_valid && !seq_abort && live[slip_req.pkt]
    && {1'b0, slip_target} <= slip_limit;

// Follow the expected start of each packet's next window
// A slip accepted after the previous one's window was issued but before its
// tag left pushes the previous one into the carried slot.
logic [1:0][SIDX_W-1:0] next_start;
logic [1:0] pending;
logic [1:0] pending_late;
logic [1:0][WIN_W-1:0] pending_target;
logic [1:0] carried;
logic [1:0] carried_late;
logic [1:0] due;
logic [1:0][SIDX_W-1:0] expect_start;
logic [1:0] expect_slipped;
logic [SIDX_W-1:0] tag_start;
logic tag_pending;
logic tag_slipped;

always_comb begin
  for (int p = 0; p < 2; p++) begin
    slip_waiting[p] = pending[p] && {1'b0, pending_target[p]} >= issued[p];
    due[p] = pending[p] && pending_target[p] == seen[p];
    expect_slipped[p] = carried[p] || due[p];
    expect_start[p] = next_start[p];
    if (carried[p]) begin
      expect_start[p] = carried_late[p] ? next_start[p] + 1'b1 : next_start[p] - 1'b1;
    end else if (due[p]) begin
      expect_start[p] = pending_late[p] ? next_start[p] + 1'b1 : next_start[p] - 1'b1;
    end
  end
  tag_pending = due[win_tag.pkt];
  tag_slipped = expect_slipped[win_tag.pkt];
  tag_start = expect_start[win_tag.pkt];
end

always_ff @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    seen <= '0;
    next_start <= '0;
    pending <= '0;
    pending_late <= '0;
    pending_target <= '0;
    carried <= '0;
    carried_late <= '0;
  end else begin
    for (int p = 0; p < 2; p++) begin
      if (decision && dec_pkt == p[0]) begin
        seen[p] <= '0;
        next_start[p] <= dec_start_sidx;
        pending[p] <= 1'b0;
        carried[p] <= 1'b0;
      end else if (counted && win_tag.pkt == p[0]) begin
        seen[p] <= seen[p] + 1'b1;
        next_start[p] <= tag_start + SIDX_W'(symbol_period(cp_long[p]));
        if (carried[p]) begin
          carried[p] <= 1'b0;
        end else if (tag_pending) begin
          pending[p] <= 1'b0;
        end
      end
      if (slip_accept && slip_req.pkt == p[0]) begin
        if (pending[p] && !(counted && win_tag.pkt == p[0] && tag_pending)) begin
          carried[p] <= 1'b1;
          carried_late[p] <= pending_late[p];
        end
        pending[p] <= 1'b1;
        pending_late[p] <= slip_req.late;
        pending_target[p] <= slip_target;
      end
    end
  end
end

// Delay the read versions to the tag
logic [1:0][VER_W-1:0] ver_q;
logic [1:0][VER_W-1:0] ver_qq;

always_ff @(posedge clk) begin
  ver_q <= buf_rd_ver;
  ver_qq <= ver_q;
end
