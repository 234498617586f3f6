// Framer proof harness

module ck_framer_formal
  import ck_pkg::*;
#(
    parameter bit MITER = 1'b0,
    // Width of the framer's spacing counter
    parameter int unsigned GAP_W = 9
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
    input logic           [                1:0][VER_W-1:0] buf_rd_ver,

    // Framer registers for the helper invariants
    // The slip proofs connect these ports to the framer's registers after flattening,
    // because the proof front end reads the framer on its own and cannot resolve a
    // hierarchical name into it. The other proofs drop these ports and the helpers.
    input logic [1:0] state_active,
    input logic [1:0][SIDX_W-1:0] state_start,
    input logic [1:0][SYM_CNT_W:0] state_count,
    input logic [1:0][SYM_CNT_W:0] state_left,
    input logic [1:0] state_slip,
    input logic [1:0] state_pend,
    input logic [1:0] state_pend_late,
    input logic [1:0][SYM_CNT_W:0] state_pend_win,
    input logic state_head,
    input logic [GAP_W-1:0] state_gap,
    input logic state_reading,
    input logic [PAIR_IDX_W:0] state_read_count,
    input logic [PIDX_W-1:0] state_read_pidx,
    input logic state_read_odd,
    input ck_tag_t state_next_tag,
    input logic [1:0] state_over,

    // Registers of the copy that never sees discarded slips
    input logic [1:0] reference_active,
    input logic [1:0][SIDX_W-1:0] reference_start,
    input logic [1:0][SYM_CNT_W:0] reference_count,
    input logic [1:0][SYM_CNT_W:0] reference_left,
    input logic [1:0] reference_slip,
    input logic [1:0] reference_pend,
    input logic [1:0] reference_pend_late,
    input logic [1:0][SYM_CNT_W:0] reference_pend_win,
    input logic reference_head,
    input logic [GAP_W-1:0] reference_gap,
    input logic reference_reading,
    input logic [PAIR_IDX_W:0] reference_read_count,
    input logic [PIDX_W-1:0] reference_read_pidx,
    input logic reference_read_odd,
    input ck_tag_t reference_next_tag,
    input logic [1:0] reference_over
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

  // Follow the windows as the checker does
  `include "ck_framer_expect.svh"

  // Give decisions only for packets without windows to come
  always_comb begin
    if (started && rst_n && decision) begin
      assume (!live[dec_pkt]);
    end
  end

  // Hold the previous tag
  ck_tag_t tag_q;
  logic tag_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
      tag_known <= 1'b0;
    end else begin
      tag_q <= win_tag;
      tag_known <= 1'b1;
    end
  end

  // Keep the write side away from the cut
  // The framer cuts a packet whose next window falls ALIGN_CUT_LEAD pairs behind the write
  // side, which these properties leave out. The harness's start can trail the framer's by a
  // window or lead it by a late slip, so the bound keeps three pairs of room. The write side
  // also stays within a quarter of the index space ahead of the window, so that the lead does
  // not wrap between the two starts. A narrowed sample index cannot reach the cut, and there
  // the contract is left out.
  if (ALIGN_CUT_LEAD < 2 ** (PIDX_W - 2)) begin : g_cut_contract
    localparam logic [PIDX_W-1:0] LEAD_LIMIT = PIDX_W'(ALIGN_CUT_LEAD - 3);
    localparam logic [PIDX_W-1:0] LEAD_FLOOR = PIDX_W'(-(2 ** (PIDX_W - 2)));

    logic [1:0][PIDX_W-1:0] harness_lead;

    always_comb begin
      for (int p = 0; p < 2; p++) begin
        harness_lead[p] = buf_wr_next_pidx - PIDX_W'(expect_start[p] >> 1);
        if (started && rst_n && live[p]) begin
          assume ($signed(harness_lead[p]) < $signed(LEAD_LIMIT)
              && $signed(harness_lead[p]) > $signed(LEAD_FLOOR));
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

  // Window properties
  // The proof front end reads immediate assertions only, so the checker states these again in SVA.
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

  // Relate the framer's records to the expected windows
  // A window in flight has been issued and its tag has not left. Its record already counts
  // it and holds the start of the window after it.
  localparam logic [WIN_W-1:0] LAST_OFFSET = WIN_W'(2);

  logic young;
  logic [1:0] in_flight;
  logic [SIDX_W-1:0] flight_start;
  logic [1:0][WIN_W-1:0] last_count;
  logic [1:0][SIDX_W-1:0] record_base;
  logic [1:0][SIDX_W-1:0] record_moved;
  logic [1:0] record_pending;
  logic [1:0] record_ok;

  assign young = state_reading && state_read_count <= TAG_READ;
  assign flight_start = {state_read_pidx - PIDX_W'(state_read_count), state_read_odd};

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      in_flight[p] = young && state_next_tag.pkt == p[0]
          && COUNT_W'(since_decision[p]) > state_read_count;
      last_count[p] = WIN_W'(num_data[p]) + LAST_OFFSET;
      if (in_flight[p]) begin
        record_base[p] = expect_start[p] + SIDX_W'(symbol_period(cp_long[p]));
        record_pending[p] = pending[p] && (carried[p] || !due[p]);
      end else begin
        record_base[p] = next_start[p];
        record_pending[p] = pending[p];
      end
      record_moved[p] = pending_late[p] ? record_base[p] + 1'b1 : record_base[p] - 1'b1;
      if (record_pending[p]) begin
        record_ok[p] = (state_pend[p] && state_pend_win[p] == pending_target[p]
            && state_pend_late[p] == pending_late[p] && !state_slip[p]
            && state_start[p] == record_base[p])
            || (!state_pend[p] && state_slip[p] && pending_target[p] == state_count[p]
            && state_start[p] == record_moved[p]);
      end else begin
        record_ok[p] = !state_pend[p] && !state_slip[p] && state_start[p] == record_base[p];
      end
    end
  end

  // Helper invariants
  always_comb begin
    if (started && rst_n) begin
      helper_gap : assert (state_gap < GAP_W'(symbol_period(1'b1) >> 1));
      helper_read_bound : assert (!state_reading || state_read_count <= WINDOW);
      helper_read_phase : assert (read_phase == (state_reading ? state_read_count : '0));
      helper_read_copy : assert (buf_rd_pidx == state_read_pidx);
      helper_first : assert (win_first == (state_reading && state_read_count == TAG_READ));
      helper_tag : assert (!(state_reading && state_read_count == TAG_READ)
          || win_tag == state_next_tag);
      helper_version : assert (!(state_reading && state_read_count == TAG_READ - 1'b1)
          || state_next_tag.nco_ver == ver_q[state_read_odd]);
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_packet
    always_comb begin
      if (started && rst_n) begin
        helper_count : assert (state_count[p] == seen[p] + WIN_W'(in_flight[p]));
        helper_live : assert (!state_active[p] || live[p]);
        helper_ending : assert (!live[p] || state_active[p]
            || (in_flight[p] && state_next_tag.last));
        helper_last : assert (!in_flight[p]
            || state_next_tag.last == (state_count[p] == last_count[p]));
        helper_left : assert (!state_active[p] || (state_count[p] < last_count[p]
            && state_count[p] + state_left[p] == last_count[p] - 1'b1));
        helper_settled : assert (state_count[p] == '0 || since_decision[p] == '1
            || (state_count[p] == WIN_W'(1) && state_reading
            && COUNT_W'(since_decision[p]) >= state_read_count + 2'd2));
        helper_waiting : assert (!state_active[p] || state_head == 1'(p)
            || state_count[p] == '0);
        helper_pending : assert (!live[p] || !pending[p] || (pending_target[p] >= SLIP_DISTANCE
            && pending_target[p] < last_count[p] && pending_target[p] >= seen[p]
            && (!carried[p] || pending_target[p] > seen[p])));
        helper_carried : assert (!live[p] || !carried[p] || (in_flight[p] && pending[p]));
        helper_flight : assert (!live[p] || !in_flight[p] || (flight_start == expect_start[p]
            && state_next_tag.slip == expect_slipped[p]));
        helper_record : assert (!live[p] || !state_active[p] || record_ok[p]);
        helper_no_cut : assert (!live[p] || !state_over[p]);
      end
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

    // Run the copy on the accepted requests only
    // The proof front end reads the framer apart and takes no CFG override, unlike the checker's copy.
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

    always_comb begin
      if (started && rst_n) begin
        helper_twin : assert (reference_active == state_active
            && reference_start == state_start && reference_count == state_count
            && reference_left == state_left && reference_slip == state_slip
            && reference_pend == state_pend && reference_pend_late == state_pend_late
            && reference_pend_win == state_pend_win && reference_head == state_head
            && reference_gap == state_gap && reference_reading == state_reading
            && reference_read_count == state_read_count
            && reference_read_pidx == state_read_pidx
            && reference_read_odd == state_read_odd
            && reference_next_tag == state_next_tag && reference_over == state_over);
      end
    end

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
