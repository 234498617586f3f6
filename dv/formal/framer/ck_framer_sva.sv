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
    input logic [SYM_CNT_W:0]               slip_win,
    input logic                             slip_ack,
    input ck_slip_req_t                     slip_ack_req,
    input logic [SYM_CNT_W:0]               slip_ack_win,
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

  // Read the packet contexts
  logic [1:0] cp_long;
  logic [1:0][SYM_CNT_W-1:0] num_data;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      cp_long[p] = ctx_slots[p].cp_long;
      num_data[p] = ctx_slots[p].num_data;
    end
  end

  // Follow the windows as the proof harness does
  `include "ck_framer_expect.svh"

  // Sort out the discarded slip requests
  logic slip_discard;

  assign slip_discard = slip_valid && !slip_accept;

  // Run a copy that never sees discarded slips
  logic reference_slip_ack;
  ck_slip_req_t reference_slip_ack_req;
  logic [SYM_CNT_W:0] reference_slip_ack_win;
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
      .slip_valid      (slip_accept),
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

  // Count what the properties have seen
  int unsigned windows_seen = 0;
  int unsigned accepted_slips = 0;
  int unsigned discarded_slips = 0;
  int unsigned late_slips = 0;
  int unsigned slips_at_count = 0;
  int unsigned slipped_windows = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      windows_seen <= windows_seen + 32'(win_first);
      accepted_slips <= accepted_slips + 32'(slip_accept);
      discarded_slips <= discarded_slips + 32'(slip_discard);
      late_slips <= late_slips + 32'(slip_accept && slip_req.late);
      slips_at_count <= slips_at_count
          + 32'(slip_accept && {1'b0, slip_target} == issued[slip_req.pkt]);
      slipped_windows <= slipped_windows + 32'(counted && tag_slipped);
    end
  end

  // Window properties
  // The harness states these as immediate assertions, the only form the proof front end reads.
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

  // Slip contract of the stimulus
  slip_contract_window : assert property (@(posedge clk) disable iff (!rst_n)
    slip_valid |-> slip_win <= MAX_SLIP_WIN && {1'b0, slip_target} >= issued[slip_req.pkt])
  else $error("ck_framer_sva: slip for window %0d of packet %0d, %0d windows issued",
      $sampled(slip_target), $sampled(slip_req.pkt), $sampled(issued[slip_req.pkt]));

  slip_contract_issue : assert property (@(posedge clk) disable iff (!rst_n)
    slip_valid && {1'b0, slip_target} == issued[slip_req.pkt] |=> !read_start)
  else $error("ck_framer_sva: slip for a window issued in the same cycle");

  slip_contract_waiting : assert property (@(posedge clk) disable iff (!rst_n)
    !(slip_accept && slip_waiting[slip_req.pkt]))
  else $error("ck_framer_sva: second slip while one waits");

  // Slip properties
  discarded_slip_unacknowledged : assert property (@(posedge clk) disable iff (!rst_n)
    slip_discard |=> !slip_ack)
  else $error("ck_framer_sva: a discarded slip was acknowledged");

  accepted_slip_acknowledged : assert property (@(posedge clk) disable iff (!rst_n)
    slip_accept |=> slip_ack)
  else $error("ck_framer_sva: an accepted slip was not acknowledged");

  slip_ack_window : assert property (@(posedge clk) disable iff (!rst_n)
    slip_ack |-> $past(slip_accept) && slip_ack_req == $past(slip_req)
        && slip_ack_win == $past(slip_target))
  else $error("ck_framer_sva: acknowledged window %0d, expected %0d", $sampled(slip_ack_win),
      $past(slip_target));

  slip_moves_window : assert property (@(posedge clk) disable iff (!rst_n)
    counted |-> buf_rd_en && buf_rd_pidx == PIDX_W'(tag_start >> 1) + PIDX_W'(TAG_READ)
        && win_tag.nco_ver == ver_qq[tag_start[0]] && win_tag.slip == tag_slipped)
  else $error("ck_framer_sva: window %0d of packet %0d starts at pair %0d, expected sample %0d",
      $sampled(seen[win_tag.pkt]), $sampled(win_tag.pkt), $sampled(buf_rd_pidx) - 3,
      $sampled(tag_start));

  discarded_slip_ignored : assert property (@(posedge clk) disable iff (!rst_n)
    slip_ack == reference_slip_ack
        && (!slip_ack || slip_ack_req == reference_slip_ack_req
        && slip_ack_win == reference_slip_ack_win)
        && buf_rd_en == reference_rd_en && (!buf_rd_en || buf_rd_pidx == reference_rd_pidx)
        && buf_keep_valid == reference_keep_valid
        && (!buf_keep_valid || buf_keep_pidx == reference_keep_pidx)
        && win_valid == reference_win_valid && win_first == reference_win_first
        && (!win_valid || win_data == reference_win_data) && win_tag == reference_win_tag
        && pkt_done == reference_pkt_done && (!pkt_done || pkt_done_pkt == reference_pkt_done_pkt))
  else $error("ck_framer_sva: a discarded slip changed the framer's outputs");

endmodule
