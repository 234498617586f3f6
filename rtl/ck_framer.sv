// FFT window framer

module ck_framer
  import ck_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_BUILD,
    parameter type slip_req_t = ck_slip_req_t,
    parameter type tag_t = ck_tag_t
) (
    input logic clk,
    input logic rst_n,

    input ck_ctx_slots_t ctx_slots,
    input logic          seq_abort,

    input logic              dec_valid,
    input logic              dec_ok,
    input logic              dec_pkt,
    input logic [SIDX_W-1:0] dec_start_sidx,

    input  logic                    slip_valid,
    input  slip_req_t               slip_req,
    input  logic      [SYM_CNT_W:0] slip_win,
    output logic                    slip_ack,
    output slip_req_t               slip_ack_req,
    output logic      [SYM_CNT_W:0] slip_ack_win,

    input  logic           [     PIDX_W-1:0]            buf_wr_next_pidx,
    output logic                                        buf_rd_en,
    output logic           [     PIDX_W-1:0]            buf_rd_pidx,
    input  ck_derot_pair_t [CFG.num_ant-1:0]            buf_rd_data,
    input  logic           [            1:0][VER_W-1:0] buf_rd_ver,
    output logic                                        buf_keep_valid,
    output logic           [     PIDX_W-1:0]            buf_keep_pidx,

    output logic                             win_valid,
    output logic                             win_first,
    output ck_derot_pair_t [CFG.num_ant-1:0] win_data,
    output tag_t                             win_tag,

    output logic pkt_done,
    output logic pkt_done_pkt,

    output logic [1:0]                cut,
    output logic [1:0][SYM_CNT_W-1:0] cut_data
);

  localparam int unsigned NUM_PKT = 2;
  localparam int unsigned WIN_CNT_W = SYM_CNT_W + 1;
  localparam int unsigned READ_CNT_W = PAIR_IDX_W + 1;
  localparam int unsigned GAP_W = 9;
  localparam logic [READ_CNT_W-1:0] LAST_READ = READ_CNT_W'(PAIRS_PER_SYMBOL);
  localparam logic [PIDX_W-1:0] EVEN_SPAN = PIDX_W'(PAIRS_PER_SYMBOL);
  localparam logic [SIDX_W-1:0] ONE_SAMPLE = SIDX_W'(1'b1);
  localparam logic [WIN_CNT_W-1:0] DATA_FIRST_COUNT = WIN_CNT_W'(2'd2);
  localparam logic [WIN_CNT_W-1:0] SLIP_DISTANCE = WIN_CNT_W'(3'd6);
  localparam logic [PIDX_W-1:0] CUT_LEAD = PIDX_W'(ALIGN_CUT_LEAD);
  localparam logic [PIDX_W-1:0] NEEDED_SPAN = PIDX_W'(ALIGN_DEPTH);

  // Packet records
  logic           [    NUM_PKT-1:0]                rec_active_q;
  logic           [    NUM_PKT-1:0][   SIDX_W-1:0] rec_start_q;
  logic           [    NUM_PKT-1:0][WIN_CNT_W-1:0] rec_count_q;
  logic           [    NUM_PKT-1:0][WIN_CNT_W-1:0] rec_left_q;
  logic           [    NUM_PKT-1:0]                rec_slip_q;
  logic           [    NUM_PKT-1:0]                rec_pend_q;
  logic           [    NUM_PKT-1:0]                rec_pend_late_q;
  logic           [    NUM_PKT-1:0][WIN_CNT_W-1:0] rec_pend_win_q;
  logic                                            head_q;

  // Issue control
  logic                                            present_q;
  logic                                            changed_q;
  logic           [      GAP_W-1:0]                gap_q;
  logic                                            issue;
  logic                                            issue_last;
  logic                                            dec_take;
  logic                                            slip_take;
  logic           [     PIDX_W-1:0]                head_base;
  logic                                            head_odd;
  logic           [  WIN_CNT_W-1:0]                slip_target;
  logic           [    NUM_PKT-1:0]                slip_hit;
  logic           [    NUM_PKT-1:0]                pend_due;
  logic           [    NUM_PKT-1:0][   SIDX_W-1:0] rec_issue_start;
  logic           [    NUM_PKT-1:0][   SIDX_W-1:0] rec_slip_start;
  logic           [    NUM_PKT-1:0][   PIDX_W-1:0] rec_lead;
  logic           [    NUM_PKT-1:0]                rec_present;

  // Overrun control
  logic           [    NUM_PKT-1:0]                rec_far;
  logic           [    NUM_PKT-1:0]                over_q;
  logic           [    NUM_PKT-1:0]                cut_now;
  logic           [    NUM_PKT-1:0][SYM_CNT_W-1:0] rec_data_issued;

  // Window read
  logic                                            reading_q;
  logic           [ READ_CNT_W-1:0]                read_count_q;
  logic           [     PIDX_W-1:0]                read_pidx_q;
  (* keep *)logic           [     PIDX_W-1:0]                read_addr_q;
  logic                                            read_odd_q;
  logic                                            rd_valid_q;
  logic                                            rd_first_q;
  logic                                            rd_second_q;
  logic                                            rd_last_q;
  logic                                            win_end_q;
  ck_derot_pair_t [CFG.num_ant-1:0]                prev_q;
  tag_t                                            next_tag_q;

  // Select the head record
  assign head_base = rec_start_q[head_q][SIDX_W-1:1];
  assign head_odd  = rec_start_q[head_q][0];

  // Check that each record's next window has its last pair written
  // A due slip moves the start only at the end of this cycle, so check the last pair of the
  // moved start instead. An early slip ends the window on pair base + 255 and a late one on
  // base + 256, whatever the parity of the start. The head is selected after the check, which
  // keeps head_q off the subtraction.
  always_comb begin
    for (int unsigned p = 0; p < NUM_PKT; p++) begin
      rec_lead[p] = buf_wr_next_pidx - rec_start_q[p][SIDX_W-1:1];
      if (!pend_due[p]) begin
        rec_present[p] = !rec_lead[p][PIDX_W-1] && (rec_lead[p] > EVEN_SPAN
            || (rec_lead[p] == EVEN_SPAN && !rec_start_q[p][0]));
      end else if (rec_pend_late_q[p]) begin
        rec_present[p] = !rec_lead[p][PIDX_W-1] && rec_lead[p] > EVEN_SPAN;
      end else begin
        rec_present[p] = !rec_lead[p][PIDX_W-1] && rec_lead[p] >= EVEN_SPAN;
      end
    end
  end

  // Find records whose next window the write side is about to reach
  // The flag is registered and acts a cycle later, so the threshold leaves room for two more
  // pairs of lead: one write and one early slip that moves the start back.
  always_comb begin
    for (int unsigned p = 0; p < NUM_PKT; p++) begin
      rec_far[p] = !rec_lead[p][PIDX_W-1] && rec_lead[p] >= CUT_LEAD;
      cut_now[p] = over_q[p] && rec_active_q[p] && !seq_abort;
      rec_data_issued[p] = rec_count_q[p] > DATA_FIRST_COUNT
          ? SYM_CNT_W'(rec_count_q[p] - DATA_FIRST_COUNT) : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      over_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PKT; p++) begin
        over_q[p] <= rec_active_q[p] && rec_far[p] && !(issue && head_q == p[0]);
      end
    end
  end

  // Decide the issue
  // A cut that moves the head leaves present_q describing the old head for one cycle, so the
  // cut holds the issue like a decision or a slip does.
  assign issue = rec_active_q[head_q] && present_q && gap_q == '0 && !changed_q && !reading_q
      && !seq_abort && !over_q[head_q];
  assign issue_last = issue && rec_left_q[head_q] == '0;

  // Accept decisions and slips
  // A slip moves the sixth window after the one it was measured on, so the window it moves
  // does not depend on when the request arrives. It waits in the record until that window is next.
  assign dec_take = dec_valid && dec_ok && !seq_abort && !rec_active_q[dec_pkt];
  assign slip_target = slip_win + SLIP_DISTANCE;
  assign slip_take = slip_valid && !seq_abort && rec_active_q[slip_req.pkt] && !over_q[slip_req.pkt]
      && slip_target <= WIN_CNT_W'(ctx_slots[slip_req.pkt].num_data) + WIN_CNT_W'(1'b1);

  // Step each record by one period, or move its next window by a due slip
  always_comb begin
    for (int unsigned p = 0; p < NUM_PKT; p++) begin
      slip_hit[p] = slip_take && slip_req.pkt == p[0];
      pend_due[p] = rec_active_q[p] && rec_pend_q[p] && rec_pend_win_q[p] == rec_count_q[p];
      rec_issue_start[p] = rec_start_q[p] + SIDX_W'(symbol_period(ctx_slots[p].cp_long));
      rec_slip_start[p] = rec_start_q[p] + slip_step(1'b1, rec_pend_late_q[p]);
    end
  end

  // Update the records
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_active_q <= '0;
      rec_start_q <= '0;
      rec_count_q <= '0;
      rec_left_q <= '0;
      rec_slip_q <= '0;
      rec_pend_q <= '0;
      rec_pend_late_q <= '0;
      rec_pend_win_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PKT; p++) begin
        if (seq_abort) begin
          rec_active_q[p] <= 1'b0;
          rec_slip_q[p]   <= 1'b0;
          rec_pend_q[p]   <= 1'b0;
        end else if (cut_now[p]) begin
          rec_active_q[p] <= 1'b0;
          rec_slip_q[p]   <= 1'b0;
          rec_pend_q[p]   <= 1'b0;
        end else if (dec_take && dec_pkt == p[0]) begin
          rec_active_q[p] <= 1'b1;
          rec_start_q[p]  <= dec_start_sidx;
          rec_count_q[p]  <= '0;
          rec_left_q[p]   <= WIN_CNT_W'(ctx_slots[p].num_data) + WIN_CNT_W'(1'b1);
          rec_slip_q[p]   <= 1'b0;
          rec_pend_q[p]   <= 1'b0;
        end else begin
          if (issue && head_q == p[0]) begin
            rec_active_q[p] <= rec_left_q[p] != '0;
            rec_start_q[p]  <= rec_issue_start[p];
            rec_count_q[p]  <= rec_count_q[p] + WIN_CNT_W'(1'b1);
            rec_left_q[p]   <= rec_left_q[p] - WIN_CNT_W'(1'b1);
            rec_slip_q[p]   <= 1'b0;
          end else if (pend_due[p]) begin
            rec_start_q[p] <= rec_slip_start[p];
            rec_slip_q[p]  <= 1'b1;
            rec_pend_q[p]  <= 1'b0;
          end
          if (slip_hit[p]) begin
            rec_pend_q[p]      <= 1'b1;
            rec_pend_late_q[p] <= slip_req.late;
            rec_pend_win_q[p]  <= slip_target;
          end
        end
      end
    end
  end

  // Move the head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= 1'b0;
    end else if (issue_last || cut_now[head_q]) begin
      head_q <= !head_q;
    end else if (dec_take && !rec_active_q[head_q]) begin
      head_q <= dec_pkt;
    end
  end

  // Register the issue conditions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      present_q <= 1'b0;
      changed_q <= 1'b0;
      gap_q     <= '0;
    end else begin
      present_q <= rec_present[head_q];
      changed_q <= (dec_valid && dec_ok) || slip_take || |cut_now;
      if (issue) begin
        gap_q <= half_period(ctx_slots[head_q].cp_long) - GAP_W'(1'b1);
      end else if (gap_q != '0) begin
        gap_q <= gap_q - GAP_W'(1'b1);
      end
    end
  end

  // Read the window's pairs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q    <= 1'b0;
      read_count_q <= '0;
      read_pidx_q  <= '0;
      read_odd_q   <= 1'b0;
    end else if (issue) begin
      reading_q    <= 1'b1;
      read_count_q <= '0;
      read_pidx_q  <= head_base;
      read_odd_q   <= head_odd;
    end else if (reading_q) begin
      reading_q    <= read_count_q != LAST_READ;
      read_count_q <= read_count_q + READ_CNT_W'(1'b1);
      read_pidx_q  <= read_pidx_q + PIDX_W'(1'b1);
    end
  end

  // Copy the read index for the buffer address
  // The buffer's read address pins load the index far more than its own adder can afford,
  // so a second register with the same value drives them. The keep attribute stops
  // synthesis from merging the two.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_addr_q <= '0;
    end else if (issue) begin
      read_addr_q <= head_base;
    end else if (reading_q) begin
      read_addr_q <= read_pidx_q + PIDX_W'(1'b1);
    end
  end

  assign buf_rd_en   = reading_q;
  assign buf_rd_pidx = read_addr_q;

  // Track read data in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q  <= 1'b0;
      rd_first_q  <= 1'b0;
      rd_second_q <= 1'b0;
      rd_last_q   <= 1'b0;
      win_end_q   <= 1'b0;
    end else begin
      rd_valid_q  <= reading_q;
      rd_first_q  <= reading_q && read_count_q == '0;
      rd_second_q <= rd_first_q;
      rd_last_q   <= reading_q && read_count_q == LAST_READ;
      win_end_q   <= rd_last_q;
    end
  end

  // Hold the previous pair
  always_ff @(posedge clk) begin
    if (rd_valid_q) begin
      prev_q <= buf_rd_data;
    end
  end

  // Realign odd starts by one sample
  always_ff @(posedge clk) begin
    if (rd_valid_q && !rd_first_q) begin
      for (int unsigned a = 0; a < CFG.num_ant; a++) begin
        if (read_odd_q) begin
          win_data[a][0] <= prev_q[a][1];
          win_data[a][1] <= buf_rd_data[a][0];
        end else begin
          win_data[a] <= prev_q[a];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid <= 1'b0;
      win_first <= 1'b0;
    end else begin
      win_valid <= rd_valid_q && !rd_first_q;
      win_first <= rd_second_q;
    end
  end

  // Build the tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_tag_q <= '0;
      win_tag    <= '0;
    end else begin
      if (issue) begin
        next_tag_q.pkt   <= head_q;
        next_tag_q.kind  <= window_kind(rec_count_q[head_q]);
        next_tag_q.index <= data_index(rec_count_q[head_q]);
        next_tag_q.last  <= rec_left_q[head_q] == '0;
        next_tag_q.slip  <= rec_slip_q[head_q];
      end
      if (rd_first_q) begin
        next_tag_q.nco_ver <= read_odd_q ? buf_rd_ver[1] : buf_rd_ver[0];
      end
      if (rd_second_q) begin
        win_tag <= next_tag_q;
      end
    end
  end

  // Signal the end of a packet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_done     <= 1'b0;
      pkt_done_pkt <= 1'b0;
    end else begin
      pkt_done     <= win_end_q && win_tag.last;
      pkt_done_pkt <= win_tag.pkt;
    end
  end

  // Report cut packets
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut      <= '0;
      cut_data <= '0;
    end else begin
      cut <= cut_now;
      for (int unsigned p = 0; p < NUM_PKT; p++) begin
        if (cut_now[p]) begin
          cut_data[p] <= rec_data_issued[p];
        end
      end
    end
  end

  // Acknowledge accepted slips
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_ack     <= 1'b0;
      slip_ack_req <= '0;
      slip_ack_win <= '0;
    end else begin
      slip_ack     <= slip_take;
      slip_ack_req <= slip_req;
      slip_ack_win <= slip_target;
    end
  end

  // Report the oldest pair still needed
  assign buf_keep_valid = reading_q || rec_active_q[head_q];
  assign buf_keep_pidx  = reading_q ? read_pidx_q : head_base;

  function automatic logic [SIDX_W-1:0] slip_step(input logic hit, input logic late);
    if (!hit) begin
      return '0;
    end
    return late ? ONE_SAMPLE : -ONE_SAMPLE;
  endfunction

  function automatic logic [GAP_W-1:0] half_period(input logic cp_long);
    return GAP_W'(symbol_period(cp_long) >> 1);
  endfunction

  function automatic ck_kind_e window_kind(input logic [WIN_CNT_W-1:0] count);
    if (count == '0) begin
      return CK_KIND_LS1;
    end
    if (count == WIN_CNT_W'(1'b1)) begin
      return CK_KIND_LS2;
    end
    return CK_KIND_DATA;
  endfunction

  function automatic logic [SYM_CNT_W-1:0] data_index(input logic [WIN_CNT_W-1:0] count);
    if (count < DATA_FIRST_COUNT) begin
      return '0;
    end
    return SYM_CNT_W'(count - DATA_FIRST_COUNT);
  endfunction

  // Assertions
  assert property (@(posedge clk) disable iff (!rst_n)
      slip_take |-> !rec_pend_q[slip_req.pkt] && (slip_target > rec_count_q[slip_req.pkt]
        || slip_target == rec_count_q[slip_req.pkt] && !(issue && head_q == slip_req.pkt)))
  else $error("ck_framer: slip for a window already issued or while another slip waits");

  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> !(rec_pend_q[head_q] && rec_pend_win_q[head_q] == rec_count_q[head_q]))
  else $error("ck_framer: window issued before its slip was applied");

  assert property (@(posedge clk) disable iff (!rst_n) |pend_due |-> $past(issue || slip_take))
  else $error("ck_framer: waiting slip came due other than after an issue or its acceptance");

  assert property (@(posedge clk) disable iff (!rst_n) read_addr_q == read_pidx_q)
  else $error("ck_framer: read address copy differs from the read index");

  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !reading_q)
  else $error("ck_framer: window issued while another is read");

  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid && dec_ok && !seq_abort |-> !rec_active_q[dec_pkt])
  else $error("ck_framer: decision for packet %0d while its record is active", dec_pkt);

  assert property (@(posedge clk) disable iff (!rst_n)
      win_first |-> win_valid [* PAIRS_PER_SYMBOL] ##1 !win_valid)
  else $error("ck_framer: window is not 256 consecutive cycles");

  assert property (@(posedge clk) disable iff (!rst_n) win_valid && !win_first |-> $past(
      win_valid
  ) && $stable(
      win_tag
  ))
  else $error("ck_framer: window interrupted or tag changed inside a window");

  assert property (@(posedge clk) disable iff (!rst_n) $rose(win_valid) |-> win_first)
  else $error("ck_framer: window without first flag");

  assert property (@(posedge clk) disable iff (!rst_n) pkt_done |-> $past(
      win_valid
  ) && $past(
      win_tag.last
  ))
  else $error("ck_framer: packet end without a last window");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {win_valid, win_first, pkt_done, slip_ack, buf_rd_en, cut}
  ))
  else $error("ck_framer: unknown control output");

  // No needed pair overwritten
  logic signed [PIDX_W-1:0] dec_lead;
  logic signed [PIDX_W-1:0] read_lead;

  assign dec_lead  = $signed(buf_wr_next_pidx - PIDX_W'(dec_start_sidx >> 1));
  assign read_lead = $signed(buf_wr_next_pidx - read_pidx_q);

  for (genvar p = 0; p < NUM_PKT; p++) begin : g_needed
    logic signed [PIDX_W-1:0] lead;

    assign lead = $signed(rec_lead[p]);

    assert property (@(posedge clk) disable iff (!rst_n) rec_active_q[p] |-> lead < $signed(
        NEEDED_SPAN
    ))
    else
      $error(
          "ck_framer: write side %0d reached pair %0d that packet %0d still needs",
          buf_wr_next_pidx,
          rec_start_q[p][SIDX_W-1:1],
          p
      );
  end

  assert property (@(posedge clk) disable iff (!rst_n) reading_q |-> read_lead <= $signed(
      NEEDED_SPAN
  ))
  else
    $error(
        "ck_framer: write side %0d passed pair %0d before its read", buf_wr_next_pidx, read_pidx_q
    );

  assert property (@(posedge clk) disable iff (!rst_n) dec_take |-> dec_lead < $signed(CUT_LEAD))
  else $error("ck_framer: decision arrives %0d pairs behind the write side", dec_lead);

endmodule
