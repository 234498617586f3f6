// Pilot angle datapath

module ck_pilot_track_front
  import ck_pkg::*;
  import ck_arith_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_BUILD
) (
    input  logic                          clk,
    input  ck_bin_t                       bin_data [CFG.num_ant],
    input  ck_chan_t                      chan_data[CFG.num_ant],
    input  logic        [CFG.num_ant-1:0] ant_mask,
    input  logic        [            1:0] qpsk,
    output logic signed [    ANGLE_W-1:0] angle
);

  localparam int unsigned NUM_ANT = CFG.num_ant;
  localparam int unsigned PROD_W = BIN_W + CHAN_W + 1;
  localparam int unsigned DROP_BITS = 4;
  localparam int unsigned TERM_W = PROD_W - DROP_BITS;
  localparam int unsigned SUM_W = TERM_W + 2;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned CORDIC_IN_W = 18;
  localparam int unsigned CORDIC_ITER = 16;
  localparam int unsigned KEEP_LOW = WORD_W - CORDIC_IN_W;
  localparam int unsigned QPSK_STAGES = 8;

  // Count the redundant sign bits of a word
  // The count is the leading-zero count of the bits that differ from the
  // sign, formed as a tree of pairs so that its depth grows with the log of
  // the width. A one below the lowest bit caps the count at WORD_W - 1.
  function automatic logic [SHIFT_W-1:0] sign_bits(input logic [WORD_W-1:0] value);
    logic [WORD_W-1:0] found;
    logic [WORD_W-1:0][SHIFT_W-1:0] count;
    found = {value[WORD_W-2:0] ^ {(WORD_W - 1) {value[WORD_W-1]}}, 1'b1};
    count = '0;
    for (int unsigned level = 0; level < SHIFT_W; level++) begin
      for (int unsigned i = 0; i < (WORD_W >> (level + 1)); i++) begin
        logic high_found;
        logic low_found;
        logic [SHIFT_W-1:0] high_count;
        logic [SHIFT_W-1:0] low_count;
        high_found = found[2*i+1];
        low_found  = found[2*i];
        high_count = count[2*i+1];
        low_count  = count[2*i];
        found[i]   = high_found | low_found;
        count[i]   = high_found ? high_count : low_count | SHIFT_W'(1 << level);
      end
    end
    return count[0];
  endfunction

  ck_bin_t bin_q[NUM_ANT];
  ck_chan_t chan_q[NUM_ANT];
  logic [1:0] qpsk_q[1:QPSK_STAGES];
  logic signed [PROD_W-1:0] prod_re[NUM_ANT];
  logic signed [PROD_W-1:0] prod_im[NUM_ANT];
  logic signed [TERM_W-1:0] term_re[MAX_ANT];
  logic signed [TERM_W-1:0] term_im[MAX_ANT];
  logic signed [TERM_W:0] half_re_q[2];
  logic signed [TERM_W:0] half_im_q[2];
  logic signed [SUM_W-1:0] sum_re_q;
  logic signed [SUM_W-1:0] sum_im_q;
  logic signed [WORD_W-1:0] plus_q;
  logic signed [WORD_W-1:0] minus_q;
  logic signed [WORD_W-1:0] plus_keep_q;
  logic signed [WORD_W-1:0] plus_neg_q;
  logic signed [WORD_W-1:0] minus_keep_q;
  logic signed [WORD_W-1:0] minus_neg_q;
  logic signed [WORD_W-1:0] word_re_q;
  logic signed [WORD_W-1:0] word_im_q;
  logic signed [WORD_W-1:0] norm_re_q;
  logic signed [WORD_W-1:0] norm_im_q;
  logic [SHIFT_W-1:0] shift_re;
  logic [SHIFT_W-1:0] shift_im;
  logic [SHIFT_W-1:0] shift_q;
  logic signed [WORD_W-1:0] shifted_re_q;
  logic signed [WORD_W-1:0] shifted_im_q;
  logic signed [CORDIC_IN_W+1:0] magnitude;
  logic unused_bits;

  // Register the inputs of enabled antennas
  always_ff @(posedge clk) begin
    for (int unsigned a = 0; a < NUM_ANT; a++) begin
      bin_q[a]  <= ant_mask[a] ? bin_data[a] : '0;
      chan_q[a] <= ant_mask[a] ? chan_data[a] : '0;
    end
    qpsk_q[1] <= qpsk;
    for (int unsigned s = 2; s <= QPSK_STAGES; s++) begin
      qpsk_q[s] <= qpsk_q[s-1];
    end
  end

  // Multiply each antenna by its conjugate channel
  for (genvar a = 0; a < NUM_ANT; a++) begin : g_ant
    ck_cmul #(
        .A_W(BIN_W),
        .B_W(CHAN_W)
    ) u_combine (
        .clk   (clk),
        .conj_b(1'b1),
        .a_re  (bin_q[a].re),
        .a_im  (bin_q[a].im),
        .b_re  (chan_q[a].re),
        .b_im  (chan_q[a].im),
        .p_re  (prod_re[a]),
        .p_im  (prod_im[a])
    );
  end

  // Drop four bits of every term
  always_comb begin
    for (int unsigned a = 0; a < MAX_ANT; a++) begin
      term_re[a] = '0;
      term_im[a] = '0;
    end
    for (int unsigned a = 0; a < NUM_ANT; a++) begin
      term_re[a] = TERM_W'(prod_re[a] >>> DROP_BITS);
      term_im[a] = TERM_W'(prod_im[a] >>> DROP_BITS);
    end
  end

  // Sum the antennas in two levels
  always_ff @(posedge clk) begin
    for (int unsigned h = 0; h < 2; h++) begin
      half_re_q[h] <= (TERM_W + 1)'(term_re[2*h]) + (TERM_W + 1)'(term_re[2*h+1]);
      half_im_q[h] <= (TERM_W + 1)'(term_im[2*h]) + (TERM_W + 1)'(term_im[2*h+1]);
    end
  end

  always_ff @(posedge clk) begin
    sum_re_q <= SUM_W'(half_re_q[0]) + SUM_W'(half_re_q[1]);
    sum_im_q <= SUM_W'(half_im_q[0]) + SUM_W'(half_im_q[1]);
  end

  // Remove the pilot value
  // The product with sI - j sQ needs only the sum, the difference and their
  // negatives, formed in two stages so that the code select of the third
  // stage shares no stage with an add.
  always_ff @(posedge clk) begin
    plus_q       <= WORD_W'(fast_add(ADD_MAX_W'(sum_re_q), ADD_MAX_W'(sum_im_q), 1'b0));
    minus_q      <= WORD_W'(fast_add(ADD_MAX_W'(sum_re_q), ~ADD_MAX_W'(sum_im_q), 1'b1));
    plus_keep_q  <= plus_q;
    plus_neg_q   <= -plus_q;
    minus_keep_q <= minus_q;
    minus_neg_q  <= -minus_q;
  end

  always_ff @(posedge clk) begin
    case (qpsk_q[QPSK_STAGES])
      2'b00: begin
        word_re_q <= plus_keep_q;
        word_im_q <= minus_neg_q;
      end
      2'b01: begin
        word_re_q <= minus_neg_q;
        word_im_q <= plus_neg_q;
      end
      2'b10: begin
        word_re_q <= minus_keep_q;
        word_im_q <= plus_keep_q;
      end
      default: begin
        word_re_q <= plus_neg_q;
        word_im_q <= minus_keep_q;
      end
    endcase
  end

  // Normalize both parts by a common shift
  assign shift_re = sign_bits($unsigned(word_re_q));
  assign shift_im = sign_bits($unsigned(word_im_q));

  always_ff @(posedge clk) begin
    norm_re_q <= word_re_q;
    norm_im_q <= word_im_q;
    shift_q   <= shift_re < shift_im ? shift_re : shift_im;
  end

  always_ff @(posedge clk) begin
    shifted_re_q <= norm_re_q <<< shift_q;
    shifted_im_q <= norm_im_q <<< shift_q;
  end

  // Take the angle
  ck_cordic_vec #(
      .IN_W(CORDIC_IN_W),
      .ITER(CORDIC_ITER)
  ) u_angle (
      .clk      (clk),
      .in_x     ($signed(shifted_re_q[WORD_W-1:KEEP_LOW])),
      .in_y     ($signed(shifted_im_q[WORD_W-1:KEEP_LOW])),
      .out_angle(angle),
      .out_mag  (magnitude)
  );

  // Bits below the angle input and the unused magnitude
  assign unused_bits = ^{shifted_re_q[KEEP_LOW-1:0], shifted_im_q[KEEP_LOW-1:0], magnitude};

endmodule
