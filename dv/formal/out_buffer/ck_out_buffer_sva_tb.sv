// Symbol buffer checker testbench

module ck_out_buffer_sva_tb;
  import ck_pkg::*;

  localparam int unsigned SYMBOL_BEATS = BEATS_PER_SYMBOL;
  localparam int unsigned DATA_W = $bits(ck_beat_data_t);
  localparam int unsigned NUM_PACKETS = 300;

  logic clk;
  logic rst_n;
  logic enable;
  logic beat_valid;
  ck_axis_beat_t beat;
  logic beat_pkt;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [DATA_W-1:0] m_axis_tdata;
  logic m_axis_tlast;
  logic [2:0] m_axis_tuser;
  logic drop;
  logic early_end_lost;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  ck_out_buffer u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .beat_valid    (beat_valid),
      .beat          (beat),
      .beat_pkt      (beat_pkt),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .drop          (drop),
      .early_end_lost(early_end_lost)
  );

  ck_out_buffer_sva u_sva (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .beat_valid    (beat_valid),
      .beat          (beat),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .drop          (drop),
      .early_end_lost(early_end_lost)
  );

  // Drive the stream sink: bursts of ready, short gaps and rare long stalls
  int stall_left;
  logic directed;

  always @(posedge clk) begin
    if (directed) begin
      m_axis_tready <= 1'b1;
    end else if (stall_left > 0) begin
      stall_left <= stall_left - 1;
      m_axis_tready <= 1'b0;
    end else if ($urandom_range(999) == 0) begin
      stall_left <= $urandom_range(900, 200);
      m_axis_tready <= 1'b0;
    end else begin
      m_axis_tready <= $urandom_range(9) != 0;
    end
  end

  // Count the beats sent and the beats the unit saw
  int unsigned beats_sent = 0;
  int unsigned beats_seen = 0;

  always @(posedge clk) begin
    if (beat_valid) begin
      beats_seen <= beats_seen + 1;
    end
  end

  // Leave the beat input idle for some cycles
  // Drive each input once in a time step. Verilator does not keep the order of two
  // nonblocking assignments to one variable when a timing control lies between them.
  task automatic idle(input int cycles);
    beat_valid <= 1'b0;
    beat <= '0;
    repeat (cycles) @(posedge clk);
  endtask

  // Send one beat, then a gap now and then
  // The beat stays on the input until the next send or idle replaces it.
  task automatic send(input logic first, input logic last, input logic packet_last,
                      input logic packet_bit);
    beat_valid <= 1'b1;
    beat <= '{
        data: {$urandom(), $urandom(), $urandom()},
        last: last,
        user: '{pkt_first: first, pkt_last: packet_last, early_end: 1'($urandom_range(1))}
    };
    beat_pkt <= packet_bit;
    beats_sent++;
    @(posedge clk);
    while ($urandom_range(15) == 0) begin
      idle(1);
    end
  endtask

  // Send one packet, cleared by enable in the middle now and then
  task automatic send_packet(input int symbols, input logic packet_bit, input int cut_at);
    int sent;
    sent = 0;
    for (int s = 0; s < symbols; s++) begin
      for (int b = 0; b < SYMBOL_BEATS; b++) begin
        if (sent == cut_at) begin
          enable <= 1'b0;
          idle($urandom_range(3, 1));
          enable <= 1'b1;
          return;
        end
        send(s == 0 && b == 0, b == SYMBOL_BEATS - 1, s == symbols - 1 && b == SYMBOL_BEATS - 1,
             packet_bit);
        sent++;
      end
    end
  endtask

  // Count beats and early-end marks that leave
  int unsigned beats_out = 0;
  int unsigned marks_out = 0;

  always @(posedge clk) begin
    if (rst_n && m_axis_tvalid && m_axis_tready) begin
      beats_out <= beats_out + 1;
      if (m_axis_tuser[2]) begin
        marks_out <= marks_out + 1;
        if (directed) begin
          $display("out_buffer_sva: directed case, early-end mark on beat %0d of the stream",
                   beats_out);
        end
      end
    end
  end

  // Clear enable in the cycle that fetches the newest committed beat, then send a whole packet
  // Only the first packet may carry an early-end mark. The second one is complete.
  task automatic run_directed();
    directed = 1'b1;
    for (int b = 0; b < SYMBOL_BEATS; b++) begin
      beat_valid <= 1'b1;
      beat <= '{
          data: DATA_W'(b),
          last: b == SYMBOL_BEATS - 1,
          user: '{pkt_first: b == 0, pkt_last: 1'b0, early_end: 1'b0}
      };
      beat_pkt <= 1'b1;
      beats_sent++;
      @(posedge clk);
    end
    idle(SYMBOL_BEATS - 1);
    enable <= 1'b0;
    @(posedge clk);
    enable <= 1'b1;
    repeat (4) @(posedge clk);
    for (int s = 0; s < 3; s++) begin
      for (int b = 0; b < SYMBOL_BEATS; b++) begin
        send(s == 0 && b == 0, b == SYMBOL_BEATS - 1, s == 2 && b == SYMBOL_BEATS - 1, 1'b0);
      end
    end
    idle(4 * SYMBOL_BEATS);
    $display("out_buffer_sva: directed case, %0d early-end marks left the buffer, 1 expected",
             marks_out);
    if (marks_out != 1) begin
      $error("out_buffer_sva: directed case, %0d early-end marks instead of 1", marks_out);
    end
    directed = 1'b0;
  endtask

  initial begin
    int cut_at;
    directed = 1'b0;
    rst_n = 1'b0;
    enable = 1'b0;
    beat_valid = 1'b0;
    beat = '0;
    beat_pkt = 1'b0;
    stall_left = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    enable <= 1'b1;
    @(posedge clk);
    run_directed();

    // Run packets of random length, some cut short
    for (int packet = 0; packet < NUM_PACKETS; packet++) begin
      cut_at = $urandom_range(3) == 0 ? $urandom_range(4 * SYMBOL_BEATS - 1) : -1;
      send_packet($urandom_range(4, 1), 1'(packet), cut_at);
      if (packet % 50 == 49) begin
        $display("out_buffer_sva: %0d packets sent, %0d tracked beats checked, %0d marks, %0d drops, %0d lost marks",
                 packet + 1, u_sva.tracked_departures, u_sva.marks_seen, u_sva.drops_seen,
                 u_sva.lost_seen);
      end

      // Reset once in mid-traffic
      if (packet == NUM_PACKETS / 2) begin
        send(1'b1, 1'b0, 1'b0, 1'b1);
        rst_n <= 1'b0;
        idle(3);
        rst_n <= 1'b1;
      end
    end

    // Drain the buffer past the longest stall
    idle(2000);

    // Fail when a beat the testbench sent never reached the unit
    if (beats_seen != beats_sent) begin
      $error("out_buffer_sva: %0d beats sent, %0d reached the unit", beats_sent, beats_seen);
    end
    if (u_sva.tracked_departures < 100 || u_sva.marks_seen == 0 || u_sva.drops_seen == 0
        || u_sva.lost_seen == 0) begin
      $error("out_buffer_sva: properties not exercised (%0d tracked, %0d marks, %0d drops, %0d lost)",
             u_sva.tracked_departures, u_sva.marks_seen, u_sva.drops_seen, u_sva.lost_seen);
    end
    $display("out_buffer_sva: done, %0d tracked beats checked", u_sva.tracked_departures);
    $finish;
  end

endmodule
