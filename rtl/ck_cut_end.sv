// Cut packet end at the symbol buffer

module ck_cut_end
  import ck_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic seq_abort,

    input logic [1:0]                cut,
    input logic [1:0][SYM_CNT_W-1:0] cut_data,

    input logic beat_valid,
    input logic beat_first,
    input logic beat_last,
    input logic beat_pkt,

    output logic       end_now,
    output logic [1:0] lost
);

  localparam int unsigned NUM_PKT = 2;

  logic [NUM_PKT-1:0]                wait_q;
  logic [NUM_PKT-1:0][SYM_CNT_W-1:0] target_q;
  logic [NUM_PKT-1:0][SYM_CNT_W-1:0] delivered_q;
  logic                              last_symbol;

  // Count the data symbols delivered for each packet bit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delivered_q <= '0;
    end else if (beat_valid) begin
      if (beat_first) begin
        delivered_q[beat_pkt] <= '0;
      end else if (beat_last) begin
        delivered_q[beat_pkt] <= delivered_q[beat_pkt] + SYM_CNT_W'(1'b1);
      end
    end
  end

  // Find the last beat of a cut packet's last issued symbol
  assign last_symbol = beat_valid && beat_last && wait_q[beat_pkt]
      && delivered_q[beat_pkt] + SYM_CNT_W'(1'b1) == target_q[beat_pkt];

  // Wait for each cut packet that issued data windows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q   <= '0;
      target_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PKT; p++) begin
        if (seq_abort) begin
          wait_q[p] <= 1'b0;
        end else if (cut[p] && cut_data[p] != '0) begin
          wait_q[p]   <= 1'b1;
          target_q[p] <= cut_data[p];
        end else if (last_symbol && beat_pkt == p[0]) begin
          wait_q[p] <= 1'b0;
        end
      end
    end
  end

  // End the packet in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_now <= 1'b0;
    end else begin
      end_now <= last_symbol;
    end
  end

  // Report a cut packet that left no symbol to mark
  for (genvar p = 0; p < NUM_PKT; p++) begin : g_lost
    assign lost[p] = cut[p] && cut_data[p] == '0;
  end

  // Assertions
  assert property (@(posedge clk) disable iff (!rst_n) end_now |-> !beat_valid)
  else $error("ck_cut_end: a beat arrives in the cycle that ends a cut packet");

  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat_first |-> !wait_q[!beat_pkt])
  else $error("ck_cut_end: packet %0d starts while the cut packet before it still waits", beat_pkt);

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({end_now, wait_q}))
  else $error("ck_cut_end: unknown control state");

endmodule
