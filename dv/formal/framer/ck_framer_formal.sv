// Framer proof harness

module ck_framer_formal
  import ck_pkg::*;
#(
    parameter bit MITER = 1'b0
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic           [                1:0] cp_long,
    input logic           [                1:0][SYM_CNT_W-1:0] num_data,
    input logic                                 seq_abort,
    input logic                                 dec_valid,
    input logic                                 dec_ok,
    input logic                                 dec_pkt,
    input logic           [         SIDX_W-1:0] dec_start_sidx,
    input logic                                 slip_valid,
    input ck_slip_req_t                         slip_req,
    input logic           [        SYM_CNT_W:0] slip_win,
    input logic           [         PIDX_W-1:0] buf_wr_next_pidx,
    input ck_derot_pair_t [CK_CFG_BUILD.num_ant-1:0] buf_rd_data,
    input logic           [                1:0][VER_W-1:0] buf_rd_ver
);

  localparam int unsigned NUM_ANT = CK_CFG_BUILD.num_ant;
  localparam int unsigned WINDOW = PAIRS_PER_SYMBOL;
  localparam int unsigned COUNT_W = $clog2(WINDOW + 1);
  localparam int unsigned SINCE_W = 10;

  ck_ctx_slots_t ctx_slots;

  always_comb begin
    ctx_slots = '0;
    for (int p = 0; p < 2; p++) begin
      ctx_slots[p].cp_long = cp_long[p];
      ctx_slots[p].num_data = num_data[p];
    end
  end

  logic slip_ack;
  ck_slip_req_t slip_ack_req;
  logic [SYM_CNT_W:0] slip_ack_win;
  logic buf_rd_en;
  logic [PIDX_W-1:0] buf_rd_pidx;
  logic buf_keep_valid;
  logic [PIDX_W-1:0] buf_keep_pidx;
  logic win_valid;
  logic win_first;
  ck_derot_pair_t [NUM_ANT-1:0] win_data;
  ck_tag_t win_tag;
  logic pkt_done;
  logic pkt_done_pkt;

  ck_framer u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctx_slots       (ctx_slots),
      .seq_abort       (seq_abort),
      .dec_valid       (dec_valid),
      .dec_ok          (dec_ok),
      .dec_pkt         (dec_pkt),
      .dec_start_sidx  (dec_start_sidx),
      .slip_valid      (slip_valid),
      .slip_req        (slip_req),
      .slip_win        (slip_win),
      .slip_ack        (slip_ack),
      .slip_ack_req    (slip_ack_req),
      .slip_ack_win    (slip_ack_win),
      .buf_wr_next_pidx(buf_wr_next_pidx),
      .buf_rd_en       (buf_rd_en),
      .buf_rd_pidx     (buf_rd_pidx),
      .buf_rd_data     (buf_rd_data),
      .buf_rd_ver      (buf_rd_ver),
      .buf_keep_valid  (buf_keep_valid),
      .buf_keep_pidx   (buf_keep_pidx),
      .win_valid       (win_valid),
      .win_first       (win_first),
      .win_data        (win_data),
      .win_tag         (win_tag),
      .pkt_done        (pkt_done),
      .pkt_done_pkt    (pkt_done_pkt)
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

  // Hold the packet contexts
  logic [1:0] cp_long_q;
  logic [1:0][SYM_CNT_W-1:0] num_data_q;

  always_ff @(posedge clk) begin
    cp_long_q <= cp_long;
    num_data_q <= num_data;
  end

  always_comb begin
    if (started) begin
      assume (cp_long == cp_long_q && num_data == num_data_q);
    end
  end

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

  // Give decisions only for packets without windows to come
  always_comb begin
    if (started && rst_n && decision) begin
      assume (!live[dec_pkt]);
    end
  end

  // Measure windows and their spacing
  logic [COUNT_W-1:0] window_count;
  logic [SINCE_W-1:0] since_first;
  logic [SINCE_W-1:0] half_previous;
  logic seen_first;
  ck_tag_t tag_q;
  logic tag_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count <= '0;
      since_first <= '0;
      half_previous <= '0;
      seen_first <= 1'b0;
      tag_q <= '0;
      tag_known <= 1'b0;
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
      tag_q <= win_tag;
      tag_known <= 1'b1;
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
  logic [SIDX_W-1:0] tag_start;
  logic tag_pending;
  logic tag_slipped;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      slip_waiting[p] = pending[p] && {1'b0, pending_target[p]} >= issued[p];
    end
    tag_pending = pending[win_tag.pkt] && pending_target[win_tag.pkt] == seen[win_tag.pkt];
    tag_slipped = carried[win_tag.pkt] || tag_pending;
    tag_start = next_start[win_tag.pkt];
    if (carried[win_tag.pkt]) begin
      tag_start = carried_late[win_tag.pkt] ? tag_start + 1'b1 : tag_start - 1'b1;
    end else if (tag_pending) begin
      tag_start = pending_late[win_tag.pkt] ? tag_start + 1'b1 : tag_start - 1'b1;
    end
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

  // Keep slip requests to the contract
  // Whether the window at the count is being issued shows one cycle later as
  // the first read of a group, so that part of the rule is assumed then.
  logic slip_at_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_at_count_q <= 1'b0;
    end else begin
      slip_at_count_q <= slip_valid && {1'b0, slip_target} == issued[slip_req.pkt];
    end
  end

  always_comb begin
    if (started && rst_n) begin
      if (slip_valid) begin
        assume (slip_win <= MAX_SLIP_WIN);
        assume ({1'b0, slip_target} >= issued[slip_req.pkt]);
      end
      assume (!(slip_accept && slip_waiting[slip_req.pkt]));
      assume (!(slip_at_count_q && read_start));
    end
  end

  // Remember the last request
  logic slip_valid_q;
  logic slip_accept_q;
  ck_slip_req_t slip_req_q;
  logic [WIN_W-1:0] slip_target_q;
  logic [1:0][VER_W-1:0] ver_q;
  logic [1:0][VER_W-1:0] ver_qq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_valid_q <= 1'b0;
      slip_accept_q <= 1'b0;
      slip_req_q <= '0;
      slip_target_q <= '0;
    end else begin
      slip_valid_q <= slip_valid;
      slip_accept_q <= slip_accept;
      slip_req_q <= slip_req;
      slip_target_q <= slip_target;
    end
  end

  always_ff @(posedge clk) begin
    ver_q <= buf_rd_ver;
    ver_qq <= ver_q;
  end

  // Window properties
  always_comb begin
    if (started && rst_n) begin
      first_in_window : assert (!win_first || win_valid);
      window_continues : assert (!(win_valid && !win_first)
          || (window_count != '0 && window_count != COUNT_W'(WINDOW)));
      window_full_length : assert (win_valid || window_count == '0
          || window_count == COUNT_W'(WINDOW));
      window_spacing : assert (!(win_first && seen_first) || since_first >= half_previous);
      tag_stable : assert (!tag_known || win_first || win_tag == tag_q);
    end
  end

  // Slip properties
  // The first read of a window is three reads before its tag, and the tag's
  // NCO version picks the element of the window's first sample.
  always_comb begin
    if (started && rst_n) begin
      discarded_slip_unacknowledged : assert (!(slip_valid_q && !slip_accept_q) || !slip_ack);
      accepted_slip_acknowledged : assert (slip_ack == slip_accept_q);
      slip_ack_window : assert (!slip_ack
          || (slip_ack_req == slip_req_q && slip_ack_win == slip_target_q));
      slip_moves_window : assert (!counted || (buf_rd_en
          && buf_rd_pidx == PIDX_W'(tag_start >> 1) + PIDX_W'(TAG_READ)
          && win_tag.nco_ver == ver_qq[tag_start[0]] && win_tag.slip == tag_slipped));
    end
  end

  // Compare with a copy that never sees discarded slips
  if (MITER) begin : g_miter
    logic reference_slip_valid;
    logic reference_slip_ack;
    ck_slip_req_t reference_slip_ack_req;
    logic [SYM_CNT_W:0] reference_slip_ack_win;
    logic reference_rd_en;
    logic [PIDX_W-1:0] reference_rd_pidx;
    logic reference_keep_valid;
    logic [PIDX_W-1:0] reference_keep_pidx;
    logic reference_win_valid;
    logic reference_win_first;
    ck_derot_pair_t [NUM_ANT-1:0] reference_win_data;
    ck_tag_t reference_win_tag;
    logic reference_pkt_done;
    logic reference_pkt_done_pkt;

    assign reference_slip_valid = slip_accept;

    // Write the alignment buffer one pair at a time
    // Both copies read the same pairs, so the comparison leaves out the window
    // data and the proof keeps to the buffer's contract of in-order writes.
    logic [PIDX_W-1:0] write_progress_q;

    always_ff @(posedge clk) begin
      write_progress_q <= buf_wr_next_pidx;
    end

    always_comb begin
      if (!rst_n || !started) begin
        assume (buf_wr_next_pidx == '0);
      end else begin
        assume (buf_wr_next_pidx == write_progress_q
            || buf_wr_next_pidx == write_progress_q + 1'b1);
      end
    end

    ck_framer u_reference (
        .clk             (clk),
        .rst_n           (rst_n),
        .ctx_slots       (ctx_slots),
        .seq_abort       (seq_abort),
        .dec_valid       (dec_valid),
        .dec_ok          (dec_ok),
        .dec_pkt         (dec_pkt),
        .dec_start_sidx  (dec_start_sidx),
        .slip_valid      (reference_slip_valid),
        .slip_req        (slip_req),
        .slip_win        (slip_win),
        .slip_ack        (reference_slip_ack),
        .slip_ack_req    (reference_slip_ack_req),
        .slip_ack_win    (reference_slip_ack_win),
        .buf_wr_next_pidx(buf_wr_next_pidx),
        .buf_rd_en       (reference_rd_en),
        .buf_rd_pidx     (reference_rd_pidx),
        .buf_rd_data     (buf_rd_data),
        .buf_rd_ver      (buf_rd_ver),
        .buf_keep_valid  (reference_keep_valid),
        .buf_keep_pidx   (reference_keep_pidx),
        .win_valid       (reference_win_valid),
        .win_first       (reference_win_first),
        .win_data        (reference_win_data),
        .win_tag         (reference_win_tag),
        .pkt_done        (reference_pkt_done),
        .pkt_done_pkt    (reference_pkt_done_pkt)
    );

    // Discarded slip property
    always_comb begin
      if (started && rst_n) begin
        discarded_slip_ignored : assert (slip_ack == reference_slip_ack
            && (!slip_ack || (slip_ack_req == reference_slip_ack_req
            && slip_ack_win == reference_slip_ack_win))
            && buf_rd_en == reference_rd_en
            && (!buf_rd_en || buf_rd_pidx == reference_rd_pidx)
            && buf_keep_valid == reference_keep_valid
            && (!buf_keep_valid || buf_keep_pidx == reference_keep_pidx)
            && win_valid == reference_win_valid && win_first == reference_win_first
            && win_tag == reference_win_tag
            && pkt_done == reference_pkt_done
            && (!pkt_done || pkt_done_pkt == reference_pkt_done_pkt));
      end
    end
  end

endmodule
