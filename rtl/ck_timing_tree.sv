// Fine timing adder tree

module ck_timing_tree #(
    parameter int unsigned NUM_IN = 256,
    parameter int unsigned IN_W   = 10,
    parameter int unsigned OUT_W  = IN_W + unsigned'($clog2(NUM_IN))
) (
    input  logic                        clk,
    input  logic [NUM_IN-1:0][IN_W-1:0] in_terms,
    output logic [ OUT_W-1:0]           out_sum
);

  localparam int unsigned LEVELS = $clog2(NUM_IN);

  logic [OUT_W-1:0] root;

  // Add pairs level by level
  // Every second level and the last one are registered.
  for (genvar l = 1; l <= LEVELS; l++) begin : g_level
    localparam int unsigned COUNT = NUM_IN >> l;
    localparam int unsigned SUM_W = IN_W + l;

    logic [  COUNT-1:0][SUM_W-1:0] total;
    logic [  COUNT-1:0][SUM_W-1:0] sum;
    logic [2*COUNT-1:0][SUM_W-2:0] below;

    if (l == 1) begin : g_leaf
      assign below = in_terms;
    end else begin : g_node
      assign below = g_level[l-1].sum;
    end

    for (genvar k = 0; k < COUNT; k++) begin : g_add
      assign total[k] = $unsigned(SUM_W'($signed(below[2*k])) + SUM_W'($signed(below[2*k+1])));
    end

    if (l % 2 == 0 || l == LEVELS) begin : g_register
      always_ff @(posedge clk) begin
        sum <= total;
      end
    end else begin : g_wire
      assign sum = total;
    end
  end

  assign root = g_level[LEVELS].sum;
  assign out_sum = root;

  // Parameter checks
  if (NUM_IN < 2 || (1 << LEVELS) != NUM_IN) begin : g_count_check
    $error("ck_timing_tree: NUM_IN must be a power of two");
  end

  if (OUT_W != IN_W + LEVELS) begin : g_width_check
    $error("ck_timing_tree: OUT_W must be IN_W + log2(NUM_IN)");
  end

endmodule
