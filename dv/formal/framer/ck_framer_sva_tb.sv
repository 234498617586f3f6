// Framer checker testbench

module ck_framer_sva_tb;
  import ck_pkg::*;

  localparam int unsigned NUM_ANT = CK_CFG_BUILD.num_ant;
  localparam int unsigned NUM_DECISIONS = 40;

  logic clk;
  logic rst_n;
  ck_ctx_slots_t ctx_slots;
  logic seq_abort;
  logic dec_valid;
  logic dec_ok;
  logic dec_pkt;
  logic [SIDX_W-1:0] dec_start_sidx;
  logic slip_valid;
  ck_slip_req_t slip_req;
  logic [SYM_CNT_W:0] slip_win;
  logic slip_ack;
  ck_slip_req_t slip_ack_req;
  logic [SYM_CNT_W:0] slip_ack_win;
  logic [PIDX_W-1:0] buf_wr_next_pidx;
  logic buf_rd_en;
  logic [PIDX_W-1:0] buf_rd_pidx;
  ck_derot_pair_t [NUM_ANT-1:0] buf_rd_data;
  logic [1:0][VER_W-1:0] buf_rd_ver;
  logic buf_keep_valid;
  logic [PIDX_W-1:0] buf_keep_pidx;
  logic win_valid;
  logic win_first;
  ck_derot_pair_t [NUM_ANT-1:0] win_data;
  ck_tag_t win_tag;
  logic pkt_done;
  logic pkt_done_pkt;
  logic [1:0] cut;
  logic [1:0][SYM_CNT_W-1:0] cut_data;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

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
      .pkt_done_pkt    (pkt_done_pkt),
      .cut             (cut),
      .cut_data        (cut_data)
  );

  ck_framer_sva u_sva (.*);

  // Advance the input stream with gaps and serve reads with random data
  always @(posedge clk) begin
    if (!rst_n) begin
      buf_wr_next_pidx <= '0;
    end else if ($urandom_range(9) != 0) begin
      buf_wr_next_pidx <= buf_wr_next_pidx + 1'b1;
    end
    buf_rd_data <= {NUM_ANT{$urandom()}};
    buf_rd_ver <= 8'($urandom());
  end

  // Request slips under the slip rule
  // Requests change at the falling edge, where the checker's window count holds
  // for the cycle of the request. A slip for the window at the count is sent
  // only while the spacing rule keeps that window from being issued.
  localparam int unsigned SLIP_DISTANCE = 6;
  localparam int unsigned ISSUE_HOLD = symbol_period(1'b0) / 2 - 1;

  always @(negedge clk) begin
    logic packet;
    int unsigned lowest;
    int unsigned last;
    int unsigned target;
    if (!rst_n || $urandom_range(40) != 0) begin
      slip_valid <= 1'b0;
    end else begin
      packet = 1'($urandom());
      lowest = u_sva.issued[packet];
      if (!(u_sva.buf_rd_en && u_sva.read_phase < ISSUE_HOLD)) begin
        lowest++;
      end
      if (lowest < SLIP_DISTANCE) begin
        lowest = SLIP_DISTANCE;
      end
      last = ctx_slots[packet].num_data + 1;

      // Pick the boundary, a window up to the packet's last, or one past it
      case ($urandom_range(3))
        0: target = lowest;
        1: target = lowest + $urandom_range(last > lowest ? last - lowest : 0);
        2: target = last + 1 + $urandom_range(3);
        default: target = lowest + $urandom_range(20);
      endcase
      if (target < lowest) begin
        target = lowest;
      end

      // Send a second slip only past the last window while one waits
      if (u_sva.slip_waiting[packet] && target <= last) begin
        target = last + 1 > lowest ? last + 1 : lowest;
      end
      slip_valid <= 1'b1;
      slip_req <= {packet, 1'($urandom())};
      slip_win <= (SYM_CNT_W + 1)'(target - SLIP_DISTANCE);
    end
  end

  // Wait for a packet bit to have no window left to issue
  task automatic wait_free(input logic packet);
    while (u_sva.live[packet]) begin
      @(posedge clk);
    end
    @(posedge clk);
  endtask

  // Wait for the other packet bit to have at most its last window left
  // A decision waits behind the other packet's windows while the write side moves on, so an
  // early one, or one far behind the write side, would reach the framer's cut, which the
  // checker leaves out.
  task automatic wait_nearly_free(input logic packet);
    while (u_sva.live[packet]
        && u_sva.issued[packet] < (SYM_CNT_W + 2)'(ctx_slots[packet].num_data) + 1) begin
      @(posedge clk);
    end
  endtask

  initial begin
    logic packet;
    rst_n = 1'b0;
    ctx_slots = '0;
    seq_abort = 1'b0;
    dec_valid = 1'b0;
    dec_ok = 1'b0;
    dec_pkt = 1'b0;
    dec_start_sidx = '0;
    slip_req = '0;
    slip_win = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    packet = 1'b0;

    // Give decisions for alternating packet bits, each with fresh settings
    for (int decision = 0; decision < NUM_DECISIONS; decision++) begin
      wait_free(packet);
      wait_nearly_free(!packet);
      ctx_slots[packet].cp_long <= 1'($urandom());
      ctx_slots[packet].num_data <= SYM_CNT_W'($urandom_range(14, 1));
      repeat ($urandom_range(600, 1)) @(posedge clk);
      dec_valid <= 1'b1;
      dec_ok <= $urandom_range(7) != 0;
      dec_pkt <= packet;
      dec_start_sidx <= SIDX_W'({buf_wr_next_pidx, 1'b0}
          - SIDX_W'($urandom_range(u_sva.live[!packet] ? 400 : 1200)));
      @(posedge clk);
      dec_valid <= 1'b0;

      // Abort now and then, or reset once in mid-traffic
      if ($urandom_range(9) == 0) begin
        repeat ($urandom_range(900)) @(posedge clk);
        seq_abort <= 1'b1;
        @(posedge clk);
        seq_abort <= 1'b0;
      end
      if (decision == NUM_DECISIONS / 2) begin
        repeat ($urandom_range(900)) @(posedge clk);
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
      end
      if (decision % 10 == 9) begin
        $display("framer_sva: %0d decisions, %0d windows, %0d slipped, %0d slips accepted, %0d discarded",
                 decision + 1, u_sva.windows_seen, u_sva.slipped_windows, u_sva.accepted_slips,
                 u_sva.discarded_slips);
      end
      packet = !packet;
    end

    // Let the last windows leave
    wait_free(1'b0);
    wait_free(1'b1);
    repeat (400) @(posedge clk);

    if (u_sva.windows_seen < 200 || u_sva.slipped_windows < 20 || u_sva.discarded_slips < 100
        || u_sva.late_slips < 5 || u_sva.accepted_slips - u_sva.late_slips < 5
        || u_sva.slips_at_count < 1) begin
      $error("framer_sva: properties not exercised (%0d windows, %0d slipped, %0d late and %0d early slips, %0d at the count, %0d discarded)",
             u_sva.windows_seen, u_sva.slipped_windows, u_sva.late_slips,
             u_sva.accepted_slips - u_sva.late_slips, u_sva.slips_at_count,
             u_sva.discarded_slips);
    end
    $display("framer_sva: done, %0d windows checked, %0d slipped, %0d late and %0d early slips, %0d at the count, %0d discarded",
             u_sva.windows_seen, u_sva.slipped_windows, u_sva.late_slips,
             u_sva.accepted_slips - u_sva.late_slips, u_sva.slips_at_count,
             u_sva.discarded_slips);
    $finish;
  end

  // The checker expects no cut packet, so fail at once on a cut instead of waiting for its windows
  assert property (@(posedge clk) disable iff (!rst_n) cut == '0)
  else $fatal(1, "framer_sva: the framer cut a packet, which the stimulus must avoid");

endmodule
