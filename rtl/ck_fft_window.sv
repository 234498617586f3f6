// FFT window timer

module ck_fft_window
  import ck_pkg::*;
#(
    parameter int unsigned DELAY = 2,
    parameter type payload_t = logic
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_first,
    input  logic                      in_last,
    input  payload_t                  in_payload,
    input  logic                      in_ovf,
    input  logic                      event_sat,
    output logic                      next_valid,
    output logic     [PAIR_IDX_W-1:0] next_index,
    output logic                      out_valid,
    output logic                      out_first,
    output logic                      out_last,
    output logic     [PAIR_IDX_W-1:0] out_index,
    output payload_t                  out_payload,
    output logic                      out_ovf
);

  localparam int unsigned COUNT_W = $clog2(DELAY + 1);
  localparam logic [PAIR_IDX_W-1:0] LAST_INDEX = PAIR_IDX_W'(PAIRS_PER_SYMBOL - 1);
  localparam logic [PAIR_IDX_W-1:0] INDEX_STEP = 1;
  localparam logic [COUNT_W-1:0] COUNT_START = COUNT_W'(DELAY - 1);
  localparam logic [COUNT_W-1:0] COUNT_ONE = 1;

  logic               first_pending;
  logic [COUNT_W-1:0] first_count;
  logic               fire;
  logic               last_pending;
  logic [COUNT_W-1:0] last_count;
  logic               upstream_ovf;
  logic               own_ovf;

  // Count down to the delayed first strobe
  assign fire = first_pending && first_count == COUNT_ONE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_pending <= 1'b0;
      first_count   <= '0;
    end else if (in_first) begin
      first_pending <= 1'b1;
      first_count   <= COUNT_START;
    end else if (first_pending) begin
      first_pending <= !fire;
      first_count   <= first_count - COUNT_ONE;
    end
  end

  // Count output positions
  // The next position is also an output, so that a stage can register its
  // decode of the position.
  always_comb begin
    next_valid = fire || (out_valid && out_index != LAST_INDEX);
    if (fire) begin
      next_index = '0;
    end else if (out_valid) begin
      next_index = out_index + INDEX_STEP;
    end else begin
      next_index = out_index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_first <= 1'b0;
      out_index <= '0;
    end else begin
      out_valid <= next_valid;
      out_first <= fire;
      out_index <= next_index;
    end
  end

  assign out_last = out_valid && out_index == LAST_INDEX;

  // Take the payload of the window that fires
  // The upstream payload holds until its next first, which is at least one
  // window after the one that fires here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_payload <= '0;
    end else if (fire) begin
      out_payload <= in_payload;
    end
  end

  // Carry the upstream overflow to the delayed last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pending <= 1'b0;
      last_count   <= '0;
      upstream_ovf <= 1'b0;
    end else if (in_last) begin
      last_pending <= 1'b1;
      last_count   <= COUNT_START;
      upstream_ovf <= in_ovf;
    end else if (last_pending) begin
      last_pending <= last_count != COUNT_ONE;
      last_count   <= last_count - COUNT_ONE;
    end
  end

  // Collect saturations over the output window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_ovf <= 1'b0;
    end else if (out_valid) begin
      own_ovf <= !out_last && (own_ovf || event_sat);
    end
  end

  assign out_ovf = upstream_ovf || own_ovf || event_sat;

  // Delay must cover the first count
  if (DELAY < 2 || DELAY >= PAIRS_PER_SYMBOL) begin : g_delay_check
    $error("ck_fft_window: DELAY must lie between 2 and 255");
  end

  // One window in flight
  assert property (@(posedge clk) disable iff (!rst_n) in_first |-> !first_pending || fire)
  else $error("ck_fft_window: a window started before the previous one left");

  assert property (@(posedge clk) disable iff (!rst_n) in_last |-> !last_pending)
  else $error("ck_fft_window: a window ended before the previous end left");

  // Last follows the delayed first by one window
  assert property (@(posedge clk) disable iff (!rst_n) out_first |-> ##(PAIRS_PER_SYMBOL - 1) out_last)
  else $error("ck_fft_window: output window is not 256 cycles long");

  // Last strobe arrives with the end of the count
  assert property (@(posedge clk) disable iff (!rst_n) last_pending && last_count == COUNT_ONE |=> out_last)
  else $error("ck_fft_window: overflow arrived outside the last position");

  // Saturations only inside a window
  assert property (@(posedge clk) disable iff (!rst_n) event_sat |-> out_valid)
  else $error("ck_fft_window: saturation outside a window");

endmodule
