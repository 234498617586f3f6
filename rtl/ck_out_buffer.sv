// Output symbol buffer

module ck_out_buffer
  import ck_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_BUILD,
    parameter type beat_t = ck_axis_beat_t
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              enable,
    input  logic                              beat_valid,
    input  beat_t                             beat,
    input  logic                              beat_pkt,
    output logic                              m_axis_tvalid,
    input  logic                              m_axis_tready,
    output logic  [$bits(ck_beat_data_t)-1:0] m_axis_tdata,
    output logic                              m_axis_tlast,
    output logic  [$bits(ck_beat_user_t)-1:0] m_axis_tuser,
    output logic                              drop,
    output logic                              early_end_lost
);

  localparam int unsigned SYMBOL_BEATS = BEATS_PER_SYMBOL;
  localparam int unsigned DEPTH = 2 * SYMBOL_BEATS;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned OFFSET_W = $clog2(SYMBOL_BEATS);
  localparam int unsigned QUEUE_DEPTH = 2;

  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);
  localparam logic [ADDR_W-1:0] SLOT_1_BASE = ADDR_W'(SYMBOL_BEATS);
  localparam logic [ADDR_W-1:0] SLOT_0_END = ADDR_W'(SYMBOL_BEATS - 1);
  localparam logic [OFFSET_W-1:0] SYMBOL_END = OFFSET_W'(SYMBOL_BEATS - 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);
  localparam logic [COUNT_W-1:0] SYMBOL_COUNT = COUNT_W'(SYMBOL_BEATS);

  typedef struct packed {
    logic          pkt_first;
    logic          pkt_last;
    ck_beat_data_t data;
  } word_t;

  typedef enum logic {
    PKT_CLOSED = 1'b0,
    PKT_OPEN   = 1'b1
  } pkt_state_e;

  // Admission state
  pkt_state_e state;
  logic packet_committed;
  logic open_pkt;
  logic [ADDR_W-1:0] wr_addr;
  logic [OFFSET_W-1:0] wr_offset;
  logic wr_slot;
  logic [COUNT_W-1:0] held;
  logic [COUNT_W-1:0] visible;
  logic [1:0] end_mark;

  // Output state
  logic [ADDR_W-1:0] rd_addr;
  logic fetch_q;
  logic fetch_last_q;
  logic fetch_mark_q;
  logic head_valid;
  logic skid_valid;
  beat_t head;
  beat_t skid;
  logic drop_q;
  logic lost_q;

  logic beat_here;
  logic starts;
  logic packet_beat;
  logic full;
  logic accept;
  logic drop_now;
  logic end_early;
  logic commit;
  logic pop;
  logic [1:0] queue_used;
  logic fetch;
  logic fetch_end;
  logic fetch_slot;
  logic newest_slot;
  logic mark_ok;
  logic mark_ram;
  logic mark_flight;
  logic mark_skid;
  word_t wr_word;
  word_t rd_word;
  beat_t incoming;
  logic [COUNT_W-1:0] held_removed;
  logic [COUNT_W-1:0] visible_added;

  // Classify the arriving beat
  assign beat_here = beat_valid && enable;
  assign starts = beat_here && state == PKT_CLOSED && beat.user.pkt_first;
  assign packet_beat = (beat_here && state == PKT_OPEN) || starts;
  assign full = held == FULL;
  assign accept = packet_beat && !full;
  assign drop_now = packet_beat && full;
  assign end_early = drop_now || (!enable && state == PKT_OPEN);
  assign commit = accept && wr_offset == SYMBOL_END;

  // Fetch when the queue will have room for the beat
  assign pop = head_valid && m_axis_tready;
  assign queue_used = 2'(head_valid) + 2'(skid_valid) + 2'(fetch_q);
  assign fetch = visible != '0 && (queue_used < 2'(QUEUE_DEPTH) || (pop && queue_used == 2'(QUEUE_DEPTH)));
  assign fetch_end = rd_addr == SLOT_0_END || rd_addr == LAST_ADDR;
  assign fetch_slot = rd_addr >= SLOT_1_BASE;

  // Find the newest committed beat of an ending packet
  // The partial symbol always sits in the write slot, so the newest committed
  // symbol ends the other slot. It is unpresented while it is unfetched, in
  // flight from the RAM, or behind the head of the queue.
  assign newest_slot = !wr_slot;
  assign mark_ok = end_early && state == PKT_OPEN && packet_committed
      && (visible != '0 || fetch_q || skid_valid);
  assign mark_ram = mark_ok && visible != '0;
  assign mark_flight = mark_ok && visible == '0 && fetch_q;
  assign mark_skid = mark_ok && visible == '0 && !fetch_q;

  // Store beats
  assign wr_word = '{
          pkt_first: beat.user.pkt_first,
          pkt_last: beat.user.pkt_last,
          data: beat.data
      };

  ck_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(word_t))
  ) u_ram (
      .clk    (clk),
      .wr_en  (accept),
      .wr_addr(wr_addr),
      .wr_data(wr_word),
      .rd_en  (fetch),
      .rd_addr(rd_addr),
      .rd_data(rd_word)
  );

  // Advance the admission state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= PKT_CLOSED;
      packet_committed <= 1'b0;
      open_pkt <= 1'b0;
    end else if (end_early || (accept && beat.user.pkt_last)) begin
      state <= PKT_CLOSED;
      packet_committed <= 1'b0;
    end else if (starts) begin
      state <= PKT_OPEN;
      packet_committed <= 1'b0;
      open_pkt <= beat_pkt;
    end else if (commit) begin
      packet_committed <= 1'b1;
    end
  end

  // Move the write position, back to the slot start on an early end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_addr   <= '0;
      wr_offset <= '0;
      wr_slot   <= 1'b0;
    end else if (end_early) begin
      wr_addr   <= wr_slot ? SLOT_1_BASE : '0;
      wr_offset <= '0;
    end else if (accept) begin
      wr_addr   <= wr_addr == LAST_ADDR ? '0 : wr_addr + 1'b1;
      wr_offset <= commit ? '0 : wr_offset + 1'b1;
      wr_slot   <= wr_slot ^ commit;
    end
  end

  // Count held and visible beats
  assign held_removed  = end_early ? COUNT_W'(wr_offset) : COUNT_W'(0);
  assign visible_added = commit ? SYMBOL_COUNT : COUNT_W'(0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
      visible <= '0;
    end else begin
      held <= held + COUNT_W'(accept) - COUNT_W'(fetch) - held_removed;
      visible <= visible + visible_added - COUNT_W'(fetch);
    end
  end

  // Keep early-end marks of unfetched symbol ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_mark <= '0;
    end else begin
      // Let the fetch of a symbol end consume a mark raised in the same cycle
      for (int slot = 0; slot < 2; slot++) begin
        if (fetch && fetch_end && fetch_slot == slot[0]) begin
          end_mark[slot] <= 1'b0;
        end else if (mark_ram && newest_slot == slot[0]) begin
          end_mark[slot] <= 1'b1;
        end
      end
    end
  end

  // Fetch the oldest visible beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_addr <= '0;
      fetch_q <= 1'b0;
      fetch_last_q <= 1'b0;
      fetch_mark_q <= 1'b0;
    end else begin
      fetch_q <= fetch;
      if (fetch) begin
        rd_addr <= rd_addr == LAST_ADDR ? '0 : rd_addr + 1'b1;
        fetch_last_q <= fetch_end;
        fetch_mark_q <= fetch_end
            && (end_mark[fetch_slot] || (mark_ram && newest_slot == fetch_slot));
      end
    end
  end

  // Rebuild the beat that arrives from the RAM
  always_comb begin
    incoming = '0;
    incoming.data = rd_word.data;
    incoming.last = fetch_last_q;
    incoming.user.pkt_first = rd_word.pkt_first;
    incoming.user.pkt_last = rd_word.pkt_last;
    incoming.user.early_end = fetch_mark_q || mark_flight;
  end

  // Shift the output queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
      skid_valid <= 1'b0;
    end else if (pop) begin
      head_valid <= skid_valid || fetch_q;
      skid_valid <= skid_valid && fetch_q;
    end else if (fetch_q) begin
      head_valid <= 1'b1;
      skid_valid <= head_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      if (skid_valid) begin
        head <= skid;
        head.user.early_end <= skid.user.early_end || mark_skid;
        skid <= incoming;
      end else begin
        head <= incoming;
      end
    end else begin
      if (!head_valid) begin
        head <= incoming;
      end else if (fetch_q) begin
        skid <= incoming;
      end else if (mark_skid) begin
        skid.user.early_end <= 1'b1;
      end
    end
  end

  assign m_axis_tvalid = head_valid;
  assign m_axis_tdata  = {head.data};
  assign m_axis_tlast  = head.last;
  assign m_axis_tuser  = head.user;

  // Report drops and lost marks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= 1'b0;
      lost_q <= 1'b0;
    end else begin
      drop_q <= drop_now;
      lost_q <= end_early && !mark_ok;
    end
  end

  assign drop = drop_q;
  assign early_end_lost = lost_q;

  // Configuration check
  if (CFG.num_ant < 1 || CFG.num_ant > MAX_ANT) begin : g_cfg_check
    $error("ck_out_buffer: unsupported antenna count");
  end

  // Stream stability
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ))
  else $error("ck_out_buffer: stream payload changed while stalled");

  // Occupancy invariants
  assert property (@(posedge clk) disable iff (!rst_n) held <= FULL && visible <= held)
  else $error("ck_out_buffer: held %0d visible %0d out of range", held, visible);

  assert property (@(posedge clk) disable iff (!rst_n)
    !(fetch_q && head_valid && skid_valid && !pop))
  else $error("ck_out_buffer: output queue overflow");

  // Upstream symbol framing
  assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> beat.last == (wr_offset == SYMBOL_END))
  else $error("ck_out_buffer: symbol end at beat %0d", wr_offset);

  assert property (@(posedge clk) disable iff (!rst_n)
    beat_valid && beat.user.pkt_last |-> beat.last)
  else $error("ck_out_buffer: packet end inside a symbol");

  assert property (@(posedge clk) disable iff (!rst_n)
    beat_here && beat.user.pkt_first |-> state == PKT_CLOSED)
  else $error("ck_out_buffer: packet start inside an open packet");

  assert property (@(posedge clk) disable iff (!rst_n)
    beat_here && state == PKT_OPEN |-> beat_pkt == open_pkt)
  else $error("ck_out_buffer: packet bit changed inside a packet");

endmodule
