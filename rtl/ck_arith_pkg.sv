// Shared adder functions

package ck_arith_pkg;

  localparam int unsigned ADD_MAX_W = 64;

  // Add two words through a parallel-prefix carry network
  // Synthesis builds a plain + as a ripple chain when its own layout
  // estimate shows time to spare, which misses the clock once wires are
  // counted in full. Writing the carries out keeps a logarithmic depth.
  // Callers extend their operands to ADD_MAX_W and keep the bits they need.
  function automatic logic [ADD_MAX_W-1:0] fast_add(
      input logic [ADD_MAX_W-1:0] a, input logic [ADD_MAX_W-1:0] b, input logic carry_in);
    logic [ADD_MAX_W-1:0] propagate;
    logic [ADD_MAX_W-1:0] generate_any;
    logic [ADD_MAX_W-1:0] propagate_all;

    // Form bit generate and propagate, with the carry in as bit 0's generate
    propagate = a ^ b;
    generate_any = a & b;
    generate_any[0] = generate_any[0] | (propagate[0] & carry_in);
    propagate_all = propagate;

    // Combine spans of doubling length
    for (int unsigned span = 1; span < ADD_MAX_W; span = span * 2) begin
      for (int i = ADD_MAX_W - 1; i >= int'(span); i--) begin
        generate_any[i]  = generate_any[i] | (propagate_all[i] & generate_any[i-span]);
        propagate_all[i] = propagate_all[i] & propagate_all[i-span];
      end
    end

    // Sum each bit with the carry into it
    return propagate ^ {generate_any[ADD_MAX_W-2:0], carry_in};
  endfunction

  // Count the rows left after one level of 3:2 compression
  function automatic int unsigned tree_rows_after(input int unsigned rows);
    return 2 * (rows / 3) + rows % 3;
  endfunction

  // Count the rows entering a level of a tree that starts with the given rows
  function automatic int unsigned tree_rows_at_level(input int unsigned rows,
                                                     input int unsigned level);
    int unsigned left;
    left = rows;
    for (int unsigned l = 0; l < level; l++) begin
      left = tree_rows_after(left);
    end
    return left;
  endfunction

  // Count the levels that bring the rows down to two
  function automatic int unsigned tree_levels(input int unsigned rows);
    int unsigned left;
    int unsigned levels;
    left   = rows;
    levels = 0;
    while (left > 2) begin
      left = tree_rows_after(left);
      levels++;
    end
    return levels;
  endfunction

endpackage
