// Pilot queue, two in and one out

module ck_chest_pilot_queue
  import ck_pkg::*;
#(
    parameter type item_t = logic [31:0],
    parameter int unsigned DEPTH = NUM_PILOTS
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic  [1:0] push_valid,
    input  item_t       push_item [2],
    output logic        pop_valid,
    output item_t       pop_item
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;

  item_t entries[DEPTH];
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [COUNT_W-1:0] count;
  logic [COUNT_W-1:0] push_count;
  logic pop;

  assign push_count = COUNT_W'(push_valid[0]) + COUNT_W'(push_valid[1]);
  assign pop = count != '0;

  // Store pushes in lane order
  always_ff @(posedge clk) begin
    if (push_valid[0]) begin
      entries[wr_ptr] <= push_item[0];
    end
    if (push_valid[1]) begin
      entries[wr_ptr+PTR_W'(push_valid[0])] <= push_item[1];
    end
  end

  // Track pointers and fill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      wr_ptr <= wr_ptr + PTR_W'(push_count);
      rd_ptr <= rd_ptr + PTR_W'(pop);
      count  <= count + push_count - COUNT_W'(pop);
    end
  end

  // Pop one entry per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_valid <= 1'b0;
    end else begin
      pop_valid <= pop;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      pop_item <= entries[rd_ptr];
    end
  end

  // Parameter checks
  if (DEPTH != (1 << PTR_W)) begin : g_depth_check
    $error("ck_chest_pilot_queue: DEPTH must be a power of two");
  end

  // Queue never overflows
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(count) + 32'(push_count) - 32'(pop) <= DEPTH)
  else $error("ck_chest_pilot_queue: overflow");

endmodule
