// Pipelined signed multiplier

module ck_mul
  import ck_arith_pkg::*;
#(
    parameter int unsigned A_W = 16,
    parameter int unsigned B_W = 16
) (
    input  logic                      clk,
    input  logic signed [    A_W-1:0] a,
    input  logic signed [    B_W-1:0] b,
    output logic signed [A_W+B_W-1:0] p
);

  localparam int unsigned P_W = A_W + B_W;
  localparam int unsigned NUM_ROWS = B_W + 1;

  localparam int unsigned NUM_LEVELS = tree_levels(NUM_ROWS);

  // Sum of the constant terms that keep every row non-negative
  function automatic logic [P_W-1:0] row_constant();
    logic [P_W-1:0] total;
    logic [P_W-1:0] one;
    total = '0;
    one   = 1;
    for (int unsigned j = 0; j + 1 < B_W; j++) begin
      total = total - (one << (A_W - 1 + j));
    end
    total = total + (one << (B_W - 1));
    total = total - (one << (A_W + B_W - 2));
    return total;
  endfunction

  logic [NUM_LEVELS:0][NUM_ROWS-1:0][P_W-1:0] tree;
  logic [P_W-1:0] sum_q;
  logic [P_W-1:0] carry_q;

  // Form partial products
  // A row holds a times one bit of b with its sign bit inverted, so it is
  // never negative; the constant row takes back the offsets. The row of the
  // sign bit of b is subtracted, which inverts its other bits instead.
  for (genvar j = 0; j < B_W; j++) begin : g_rows
    logic [A_W-1:0] row;

    always_comb begin
      row = b[j] ? $unsigned(a) : '0;
      if (j == B_W - 1) begin
        row[A_W-2:0] = ~row[A_W-2:0];
      end else begin
        row[A_W-1] = ~row[A_W-1];
      end
    end

    assign tree[0][j] = P_W'(row) << j;
  end

  assign tree[0][B_W] = row_constant();

  // Compress rows, three into two per level
  for (genvar level = 0; level < NUM_LEVELS; level++) begin : g_levels
    localparam int unsigned ROWS_IN = tree_rows_at_level(NUM_ROWS, level);
    localparam int unsigned GROUPS = ROWS_IN / 3;
    localparam int unsigned ROWS_OUT = tree_rows_after(ROWS_IN);

    for (genvar g = 0; g < GROUPS; g++) begin : g_csa
      logic [P_W-1:0] x;
      logic [P_W-1:0] y;
      logic [P_W-1:0] z;

      assign x = tree[level][3*g];
      assign y = tree[level][3*g+1];
      assign z = tree[level][3*g+2];
      assign tree[level+1][2*g] = x ^ y ^ z;
      assign tree[level+1][2*g+1] = ((x & y) | (x & z) | (y & z)) << 1;
    end

    for (genvar r = 0; r < ROWS_IN % 3; r++) begin : g_pass
      assign tree[level+1][2*GROUPS+r] = tree[level][3*GROUPS+r];
    end

    for (genvar r = ROWS_OUT; r < NUM_ROWS; r++) begin : g_idle
      assign tree[level+1][r] = '0;
    end
  end

  // Register the carry-save pair
  always_ff @(posedge clk) begin
    sum_q   <= tree[NUM_LEVELS][0];
    carry_q <= tree[NUM_LEVELS][1];
  end

  // Add the pair
  always_ff @(posedge clk) begin
    p <= $signed(P_W'(fast_add(ADD_MAX_W'(sum_q), ADD_MAX_W'(carry_q), 1'b0)));
  end

  // Parameter checks
  if (A_W < 2 || B_W < 2) begin : g_width_check
    $error("ck_mul: operands need at least two bits");
  end

  if (P_W > ADD_MAX_W) begin : g_product_check
    $error("ck_mul: the product is wider than the shared adder");
  end

endmodule
