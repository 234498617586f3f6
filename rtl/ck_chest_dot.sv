// Pipelined sum of signed products

module ck_chest_dot
  import ck_arith_pkg::*;
#(
    parameter int unsigned NUM_TERMS = 2,
    parameter int unsigned A_W = 16,
    parameter int unsigned B_W = 16,
    parameter int unsigned SUM_W = 32,
    parameter logic [NUM_TERMS-1:0] NEGATE = '0,
    parameter logic [SUM_W-1:0] ADDEND = '0,
    parameter bit SPLIT_TREE = 1'b0
) (
    input  logic                    clk,
    input  logic signed [  A_W-1:0] a  [NUM_TERMS],
    input  logic signed [  B_W-1:0] b  [NUM_TERMS],
    output logic signed [SUM_W-1:0] sum
);

  localparam int unsigned NUM_ROWS = NUM_TERMS * B_W + 1;
  localparam int unsigned LOW_W = SUM_W / 2;
  localparam int unsigned HIGH_W = SUM_W - LOW_W;

  localparam int unsigned NUM_LEVELS = tree_levels(NUM_ROWS);
  localparam int unsigned SPLIT_LEVEL = SPLIT_TREE ? (NUM_LEVELS + 1) / 2 : NUM_LEVELS + 1;

  // Sum of the constants that keep every row non-negative
  // One product is its rows plus C. A negated product inverts every row,
  // which adds one per row, and takes C away.
  function automatic logic [SUM_W-1:0] row_constant();
    logic [SUM_W-1:0] product_constant;
    logic [SUM_W-1:0] total;
    logic [SUM_W-1:0] one;
    one = 1;
    product_constant = '0;
    for (int unsigned j = 0; j + 1 < B_W; j++) begin
      product_constant = product_constant - (one << (A_W - 1 + j));
    end
    product_constant = product_constant + (one << (B_W - 1));
    product_constant = product_constant - (one << (A_W + B_W - 2));
    total = ADDEND;
    for (int unsigned t = 0; t < NUM_TERMS; t++) begin
      if (NEGATE[t]) begin
        total = total + SUM_W'(B_W) - product_constant;
      end else begin
        total = total + product_constant;
      end
    end
    return total;
  endfunction

  logic [NUM_ROWS-1:0][SUM_W-1:0] rows;
  logic [SUM_W-1:0] sum_q;
  logic [SUM_W-1:0] carry_q;
  logic [LOW_W:0] low_q;
  logic [HIGH_W-1:0] sum_high_q;
  logic [HIGH_W-1:0] carry_high_q;

  // Form partial products
  // A row holds a times one bit of b with its sign bit inverted, so it is
  // never negative. The row of the sign bit of b is subtracted, which inverts
  // its other bits instead.
  for (genvar t = 0; t < NUM_TERMS; t++) begin : g_terms
    for (genvar j = 0; j < B_W; j++) begin : g_rows
      logic [  A_W-1:0] row;
      logic [SUM_W-1:0] placed;
      always_comb begin
        row = b[t][j] ? $unsigned(a[t]) : '0;
        if (j == B_W - 1) begin
          row[A_W-2:0] = ~row[A_W-2:0];
        end else begin
          row[A_W-1] = ~row[A_W-1];
        end
        placed = SUM_W'(row) << j;
      end
      assign rows[t*B_W+j] = NEGATE[t] ? ~placed : placed;
    end
  end

  assign rows[NUM_ROWS-1] = row_constant();

  // Compress rows, three into two per level
  // With SPLIT_TREE the rows are registered halfway down the tree.
  for (genvar level = 0; level < NUM_LEVELS; level++) begin : g_levels
    localparam int unsigned ROWS_IN = tree_rows_at_level(NUM_ROWS, level);
    localparam int unsigned GROUPS = ROWS_IN / 3;
    localparam int unsigned ROWS_OUT = tree_rows_after(ROWS_IN);
    logic [ ROWS_IN-1:0][SUM_W-1:0] level_in;
    logic [ROWS_OUT-1:0][SUM_W-1:0] level_out;

    if (level == 0) begin : g_first
      assign level_in = rows;
    end else if (level == SPLIT_LEVEL) begin : g_from_register
      logic [ROWS_IN-1:0][SUM_W-1:0] split_q;

      always_ff @(posedge clk) begin
        split_q <= g_levels[level-1].level_out;
      end

      assign level_in = split_q;
    end else begin : g_from_level
      assign level_in = g_levels[level-1].level_out;
    end

    for (genvar g = 0; g < GROUPS; g++) begin : g_csa
      logic [SUM_W-1:0] x;
      logic [SUM_W-1:0] y;
      logic [SUM_W-1:0] z;
      assign x = level_in[3*g];
      assign y = level_in[3*g+1];
      assign z = level_in[3*g+2];
      assign level_out[2*g] = x ^ y ^ z;
      assign level_out[2*g+1] = ((x & y) | (x & z) | (y & z)) << 1;
    end

    for (genvar r = 0; r < ROWS_IN % 3; r++) begin : g_pass
      assign level_out[2*GROUPS+r] = level_in[3*GROUPS+r];
    end
  end

  // Register the carry-save pair
  always_ff @(posedge clk) begin
    sum_q   <= g_levels[NUM_LEVELS-1].level_out[0];
    carry_q <= g_levels[NUM_LEVELS-1].level_out[1];
  end

  // Add the low halves, then the high halves with the carry
  always_ff @(posedge clk) begin
    low_q <= (LOW_W + 1)'(sum_q[LOW_W-1:0]) + (LOW_W + 1)'(carry_q[LOW_W-1:0]);
    sum_high_q <= sum_q[SUM_W-1:LOW_W];
    carry_high_q <= carry_q[SUM_W-1:LOW_W];
  end

  always_ff @(posedge clk) begin
    sum <= $signed({sum_high_q + carry_high_q + HIGH_W'(low_q[LOW_W]), low_q[LOW_W-1:0]});
  end

  // Parameter checks
  if (A_W < 2 || B_W < 2) begin : g_width_check
    $error("ck_chest_dot: operands need at least two bits");
  end

  if (NUM_LEVELS < 2) begin : g_level_check
    $error("ck_chest_dot: the tree needs at least two levels");
  end

  if (SUM_W < A_W + B_W) begin : g_sum_check
    $error("ck_chest_dot: the sum is narrower than one product");
  end

endmodule
