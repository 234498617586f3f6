// Framer window checker

module ck_framer_sva
  import ck_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_BUILD
) (
    input logic                             clk,
    input logic                             rst_n,
    input ck_ctx_slots_t                    ctx_slots,
    input logic                             seq_abort,
    input logic                             dec_valid,
    input logic                             dec_ok,
    input logic                             dec_pkt,
    input logic [SIDX_W-1:0]                dec_start_sidx,
    input logic                             slip_valid,
    input ck_slip_req_t                     slip_req,
    input logic                             slip_ack,
    input ck_slip_req_t                     slip_ack_req,
    input logic [PIDX_W-1:0]                buf_wr_next_pidx,
    input logic                             buf_rd_en,
    input logic [PIDX_W-1:0]                buf_rd_pidx,
    input ck_derot_pair_t [CFG.num_ant-1:0] buf_rd_data,
    input logic [1:0][VER_W-1:0]            buf_rd_ver,
    input logic                             buf_keep_valid,
    input logic [PIDX_W-1:0]                buf_keep_pidx,
    input logic                             win_valid,
    input logic                             win_first,
    input ck_derot_pair_t [CFG.num_ant-1:0] win_data,
    input ck_tag_t                          win_tag,
    input logic                             pkt_done,
    input logic                             pkt_done_pkt
);

  localparam int unsigned WINDOW = PAIRS_PER_SYMBOL;
  localparam int unsigned COUNT_W = $clog2(WINDOW + 1);
  localparam int unsigned SINCE_W = 10;
  localparam logic [2:0] DECISION_TO_FIRST = 3'd6;

  // Track which packets may still issue windows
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
        half_previous <= SINCE_W'(symbol_period(ctx_slots[win_tag.pkt].cp_long) >> 1);
        seen_first <= 1'b1;
      end else if (since_first != '1) begin
        since_first <= since_first + 1'b1;
      end
    end
  end

  // Run a copy that never sees slips for finished packets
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
  ck_derot_pair_t [CFG.num_ant-1:0] reference_win_data;
  ck_tag_t reference_win_tag;
  logic reference_pkt_done;
  logic reference_pkt_done_pkt;

  assign stray = slip_valid && !live[slip_req.pkt];
  assign reference_slip_valid = slip_valid && !stray;

  ck_framer #(
      .CFG(CFG)
  ) u_reference (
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

  // Count what the properties have seen
  int unsigned windows_seen = 0;
  int unsigned stray_slips = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      windows_seen <= windows_seen + 32'(win_first);
      stray_slips <= stray_slips + 32'(stray);
    end
  end

  // Window properties
  first_in_window : assert property (@(posedge clk) disable iff (!rst_n)
    win_first |-> win_valid)
  else $error("ck_framer_sva: win_first outside a window");

  window_continues : assert property (@(posedge clk) disable iff (!rst_n)
    win_valid && !win_first |-> window_count != '0 && window_count != COUNT_W'(WINDOW))
  else $error("ck_framer_sva: window cycle %0d out of a %0d-cycle window", $sampled(window_count),
      WINDOW);

  window_full_length : assert property (@(posedge clk) disable iff (!rst_n)
    win_first |-> win_valid [* WINDOW])
  else $error("ck_framer_sva: window shorter than %0d cycles", WINDOW);

  window_spacing : assert property (@(posedge clk) disable iff (!rst_n)
    win_first && seen_first |-> since_first >= half_previous)
  else $error("ck_framer_sva: windows %0d cycles apart, at least %0d needed",
      $sampled(since_first), $sampled(half_previous));

  tag_stable : assert property (@(posedge clk) disable iff (!rst_n)
    !win_first |-> $stable(win_tag))
  else $error("ck_framer_sva: tag changed outside win_first");

  // Finished-packet slip properties
  finished_slip_unacknowledged : assert property (@(posedge clk) disable iff (!rst_n)
    stray |=> !slip_ack)
  else $error("ck_framer_sva: a slip for a finished packet was acknowledged");

  finished_slip_ignored : assert property (@(posedge clk) disable iff (!rst_n)
    slip_ack == reference_slip_ack && (!slip_ack || slip_ack_req == reference_slip_ack_req)
        && buf_rd_en == reference_rd_en && (!buf_rd_en || buf_rd_pidx == reference_rd_pidx)
        && buf_keep_valid == reference_keep_valid
        && (!buf_keep_valid || buf_keep_pidx == reference_keep_pidx)
        && win_valid == reference_win_valid && win_first == reference_win_first
        && (!win_valid || win_data == reference_win_data) && win_tag == reference_win_tag
        && pkt_done == reference_pkt_done && (!pkt_done || pkt_done_pkt == reference_pkt_done_pkt))
  else $error("ck_framer_sva: a slip for a finished packet changed the framer's outputs");

endmodule
