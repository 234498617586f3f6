// Smoothing taps and window shape per lane

module ck_chest_taps
  import ck_pkg::*;
#(
    parameter int unsigned HALF_W = 4
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          smooth_en,
    input  ck_smooth_set_t [ SMOOTH_SETS-1:0]             smooth_taps,
    input  logic           [SMOOTH_SET_W-1:0]             smooth_set,
    input  logic           [             1:0]             coef_used,
    input  logic           [             1:0][HALF_W-1:0] coef_half,
    input  logic           [             1:0][HALF_W-1:0] shape_half,
    input  logic           [             1:0]             shape_tail_down,
    output logic signed    [SMOOTH_TAP_W-1:0]             coef           [2][SMOOTH_HALF+1],
    output logic           [ SMOOTH_HALF-1:0]             keep_low       [2],
    output logic           [ SMOOTH_HALF-1:0]             keep_high      [2]
);

  localparam logic signed [SMOOTH_TAP_W-1:0] TAP_ONE = SMOOTH_TAP_W'(1) <<< SMOOTH_TAP_FRAC;

  logic signed [SMOOTH_TAP_W-1:0] coef_next[2][SMOOTH_HALF+1];

  // Pick the taps of each lane's half-width from the chosen set
  // An unused bin gets no taps, so its word is written as zero.
  always_comb begin
    for (int unsigned e = 0; e < 2; e++) begin
      for (int unsigned j = 0; j <= SMOOTH_HALF; j++) begin
        coef_next[e][j] = '0;
        if (!coef_used[e]) begin
          coef_next[e][j] = '0;
        end else if (!smooth_en) begin
          if (j == 0) begin
            coef_next[e][j] = TAP_ONE;
          end
        end else begin
          for (int unsigned s = 0; s < SMOOTH_SETS; s++) begin
            for (int unsigned h = 0; h <= SMOOTH_HALF; h++) begin
              if (32'(smooth_set) == s && 32'(coef_half[e]) == h) begin
                coef_next[e][j] = $signed(smooth_taps[s][h][j]);
              end
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    coef <= coef_next;
  end

  // Keep both sides out to the half-width, then only the open side
  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < 2; e++) begin
      for (int unsigned j = 1; j <= SMOOTH_HALF; j++) begin
        keep_low[e][j-1]  <= 32'(shape_half[e]) >= j || shape_tail_down[e];
        keep_high[e][j-1] <= 32'(shape_half[e]) >= j || !shape_tail_down[e];
      end
    end
  end

  // Only the sets that exist are picked
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_used != '0 && smooth_en |-> 32'(smooth_set) < SMOOTH_SETS)
  else $error("ck_chest_taps: smoothing set out of range");

endmodule
