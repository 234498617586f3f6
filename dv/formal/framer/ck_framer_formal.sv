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
      .slip_ack        (slip_ack),
      .slip_ack_req    (slip_ack_req),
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

  // Remember slips for packets without windows to come
  logic stray_slip_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stray_slip_q <= 1'b0;
    end else begin
      stray_slip_q <= slip_valid && !live[slip_req.pkt];
    end
  end

  // Window properties
  always_comb begin
    if (started && rst_n) begin
      finished_slip_unacknowledged : assert (!stray_slip_q || !slip_ack);
      first_in_window : assert (!win_first || win_valid);
      window_continues : assert (!(win_valid && !win_first)
          || (window_count != '0 && window_count != COUNT_W'(WINDOW)));
      window_full_length : assert (win_valid || window_count == '0
          || window_count == COUNT_W'(WINDOW));
      window_spacing : assert (!(win_first && seen_first) || since_first >= half_previous);
      tag_stable : assert (!tag_known || win_first || win_tag == tag_q);
    end
  end

  // Compare with a copy that never sees slips for finished packets
  if (MITER) begin : g_miter
    logic stray;
    logic reference_slip_valid;
    logic reference_slip_ack;
    ck_slip_req_t reference_slip_ack_req;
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

    assign stray = slip_valid && !live[slip_req.pkt];
    assign reference_slip_valid = slip_valid && !stray;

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
        .slip_ack        (reference_slip_ack),
        .slip_ack_req    (reference_slip_ack_req),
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

    // Finished-packet slip property
    always_comb begin
      if (started && rst_n) begin
        finished_slip_ignored : assert (slip_ack == reference_slip_ack
            && (!slip_ack || slip_ack_req == reference_slip_ack_req)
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
