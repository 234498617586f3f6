// Equalizer lane datapath

module ck_equalize_lane
  import ck_pkg::*;
  import ck_arith_pkg::*;
#(
    parameter  ck_cfg_t     CFG     = CK_CFG_BUILD,
    localparam int unsigned BIN_K_W = 10
) (
    input  logic                          clk,
    input  ck_bin_t                       bin_data    [CFG.num_ant],
    input  ck_chan_t                      chan_data   [CFG.num_ant],
    input  logic signed [    BIN_K_W-1:0] bin_k,
    input  logic        [CFG.num_ant-1:0] ant_mask,
    input  logic        [    ANGLE_W-1:0] phase,
    input  logic signed [    SLOPE_W-1:0] slope,
    input  logic        [   WEIGHT_W-1:0] out_scale,
    input  logic        [   WEIGHT_W-1:0] weight_scale,
    input  logic        [      EXP_W-1:0] block_exp,
    output ck_lane_t                      lane
);

  localparam int unsigned NUM_ANT = CFG.num_ant;
  localparam int unsigned PROD_W = BIN_W + CHAN_W + 1;
  localparam int unsigned POWER_W = BIN_W + CHAN_W;
  localparam int unsigned DROP_BITS = 3;
  localparam int unsigned TERM_W = PROD_W - DROP_BITS;
  localparam int unsigned NUM_W = TERM_W + 2;
  localparam int unsigned POWER_TERM_W = POWER_W - DROP_BITS;
  localparam int unsigned DEN_W = POWER_TERM_W + 2;
  localparam int unsigned LZ_W = 5;
  localparam int unsigned WIDE_W = NUM_W + DEN_W;
  localparam int unsigned NQ_W = 20;
  localparam int unsigned NQ_SHIFT = 16;
  localparam int unsigned MANT_W = 18;
  localparam int unsigned RECIP_W = 19;
  localparam int unsigned RECIP_FRAC = 17;
  localparam int unsigned SEED_INDEX_W = 6;
  localparam int unsigned SEED_W = 9;
  localparam int unsigned SEED_SHIFT = 8;
  localparam int unsigned NR_PROD_W = 2 * RECIP_W;
  localparam int unsigned SCALE_W = WEIGHT_W + 1;
  localparam int unsigned GAIN_PROD_W = RECIP_W + SCALE_W;
  localparam int unsigned GAIN_W = 19;
  localparam int unsigned GAIN_SHIFT = 7;
  localparam int unsigned ROT_W = NQ_W + ANGLE_W + 1;
  localparam int unsigned ROT_SHIFT = 14;
  localparam int unsigned ROTATED_W = 21;
  localparam int unsigned OUT_PROD_W = ROTATED_W + GAIN_W;
  localparam int unsigned OUT_SHIFT = 17;
  localparam int unsigned ROUNDED_W = OUT_PROD_W - OUT_SHIFT + 1;
  localparam int unsigned WEIGHT_PROD_W = RECIP_W + SCALE_W;
  localparam int unsigned WEIGHT_BITS = 26;
  localparam int unsigned WEIGHT_SHIFT_W = 7;
  localparam int unsigned WEIGHT_AMOUNT_W = 5;
  localparam int signed WEIGHT_BIAS = 41;
  localparam logic signed [WEIGHT_SHIFT_W-1:0] WEIGHT_LIMIT = WEIGHT_SHIFT_W'(WEIGHT_BITS);
  localparam int unsigned ANGLE_PROD_W = SLOPE_W + BIN_K_W;
  localparam int unsigned ANGLE_FINE_W = ANGLE_W + 8;

  // Stage numbers, counted from the input cycle
  localparam int unsigned ST_NORM = 9;
  localparam int unsigned ST_ANGLE_MUL = 10;
  localparam int unsigned ST_ROTATE = 17;
  localparam int unsigned ST_ZERO = 7;
  localparam int unsigned ST_WEIGHT = 12;
  localparam int unsigned ST_ROUND = 24;
  localparam int unsigned ST_OUT = 25;

  localparam logic [RECIP_W-1:0] TWO = RECIP_W'(1) << (RECIP_FRAC + 1);

  // Reciprocal seeds, 1 / (1 + (2i + 1) / 128) with nine fraction bits
  function automatic logic [SEED_W-1:0] seed_value(input int unsigned index);
    return SEED_W'((2 * 65536 + 129 + 2 * index) / (2 * (129 + 2 * index)));
  endfunction

  function automatic logic [(1<<SEED_INDEX_W)-1:0][SEED_W-1:0] seed_table();
    logic [(1<<SEED_INDEX_W)-1:0][SEED_W-1:0] table_value;
    for (int unsigned i = 0; i < (1 << SEED_INDEX_W); i++) begin
      table_value[i] = seed_value(i);
    end
    return table_value;
  endfunction

  localparam logic [(1<<SEED_INDEX_W)-1:0][SEED_W-1:0] SEED_TABLE = seed_table();

  // Count leading zeros of the power
  function automatic logic [LZ_W-1:0] leading_zeros(input logic [DEN_W-1:0] value);
    logic [LZ_W-1:0] count;
    count = LZ_W'(DEN_W - 1);
    for (int unsigned i = 0; i < DEN_W; i++) begin
      if (value[i]) begin
        count = LZ_W'(DEN_W - 1 - i);
      end
    end
    return count;
  endfunction

  // Clip the normalized numerator to NQ_W bits
  function automatic logic signed [NQ_W-1:0] clip_numerator(input logic signed [WIDE_W-1:0] value);
    logic [WIDE_W-NQ_SHIFT-NQ_W:0] high;
    high = value[WIDE_W-1:NQ_SHIFT+NQ_W-1];
    if (high != {(WIDE_W - NQ_SHIFT - NQ_W + 1) {value[WIDE_W-1]}}) begin
      return $signed({value[WIDE_W-1], {(NQ_W - 1) {~value[WIDE_W-1]}}});
    end
    return $signed(value[NQ_SHIFT+NQ_W-1:NQ_SHIFT]);
  endfunction

  // Clip the output to OUT_W bits
  function automatic logic signed [OUT_W-1:0] clip_output(input logic signed [ROUNDED_W-1:0] value);
    logic [ROUNDED_W-OUT_W:0] high;
    high = value[ROUNDED_W-1:OUT_W-1];
    if (high != {(ROUNDED_W - OUT_W + 1) {value[ROUNDED_W-1]}}) begin
      return $signed({value[ROUNDED_W-1], {(OUT_W - 1) {~value[ROUNDED_W-1]}}});
    end
    return $signed(value[OUT_W-1:0]);
  endfunction

  ck_bin_t bin_q[NUM_ANT];
  ck_chan_t chan_q[NUM_ANT];
  logic signed [PROD_W-1:0] num_re[NUM_ANT];
  logic signed [PROD_W-1:0] num_im[NUM_ANT];
  logic signed [POWER_W-1:0] power_re[NUM_ANT];
  logic signed [POWER_W-1:0] power_im[NUM_ANT];
  logic [POWER_W-1:0] power_q[NUM_ANT];

  logic signed [TERM_W-1:0] term_re[MAX_ANT];
  logic signed [TERM_W-1:0] term_im[MAX_ANT];
  logic [POWER_TERM_W-1:0] term_power[MAX_ANT];
  logic signed [TERM_W:0] half_re_q[2];
  logic signed [TERM_W:0] half_im_q[2];
  logic [POWER_TERM_W:0] half_power_q[2];
  logic signed [NUM_W-1:0] num_re_q;
  logic signed [NUM_W-1:0] num_im_q;
  logic [DEN_W-1:0] den_q;

  logic signed [NUM_W-1:0] lz_num_re_q;
  logic signed [NUM_W-1:0] lz_num_im_q;
  logic [DEN_W-1:0] lz_den_q;
  logic [LZ_W-1:0] lz_q;
  logic zero_q[ST_ZERO:ST_ROUND];

  logic signed [WIDE_W-1:0] wide_re_q;
  logic signed [WIDE_W-1:0] wide_im_q;
  logic [DEN_W-1:0] den_norm_q;
  logic [LZ_W-1:0] shift_lz_q;

  logic signed [NQ_W-1:0] nq_re_q[ST_NORM:ST_ROTATE];
  logic signed [NQ_W-1:0] nq_im_q[ST_NORM:ST_ROTATE];
  logic [MANT_W-1:0] mant_q[ST_NORM:ST_NORM+5];
  logic [SEED_W-1:0] seed_q;
  logic [LZ_W-1:0] exponent_q;

  logic signed [RECIP_W-1:0] mant_signed;
  logic signed [RECIP_W-1:0] mant_late;
  logic signed [RECIP_W-1:0] recip0;
  logic signed [RECIP_W-1:0] recip0_q[3];
  logic signed [RECIP_W-1:0] recip1;
  logic signed [RECIP_W-1:0] recip1_q[3];
  logic signed [RECIP_W-1:0] recip2;
  logic signed [NR_PROD_W-1:0] check0;
  logic signed [NR_PROD_W-1:0] step0;
  logic signed [NR_PROD_W-1:0] check1;
  logic signed [NR_PROD_W-1:0] step1;
  logic signed [RECIP_W-1:0] error0_q;
  logic signed [RECIP_W-1:0] error1_q;

  logic signed [SCALE_W-1:0] out_scale_signed;
  logic signed [SCALE_W-1:0] weight_scale_signed;
  logic signed [GAIN_PROD_W-1:0] gain_prod;
  logic signed [GAIN_W-1:0] gain;

  logic signed [BIN_K_W-1:0] bin_k_q[1:ST_ANGLE_MUL];
  logic signed [ANGLE_PROD_W-1:0] angle_prod;
  logic [ANGLE_FINE_W-1:0] angle_q;
  logic signed [ANGLE_W-1:0] cos_value;
  logic signed [ANGLE_W-1:0] sin_value;
  logic signed [ROT_W-1:0] rot_re;
  logic signed [ROT_W-1:0] rot_im;
  logic signed [ROTATED_W-1:0] rotated_re_q;
  logic signed [ROTATED_W-1:0] rotated_im_q;

  logic signed [OUT_PROD_W-1:0] out_re;
  logic signed [OUT_PROD_W-1:0] out_im;
  logic signed [ROUNDED_W-1:0] rounded_re_q;
  logic signed [ROUNDED_W-1:0] rounded_im_q;

  logic signed [WEIGHT_PROD_W-1:0] weight_prod;
  logic signed [WEIGHT_SHIFT_W-1:0] weight_shift_q;
  logic weight_full_q;
  logic weight_empty_q;
  logic [WEIGHT_AMOUNT_W-1:0] weight_amount_q;
  logic [WEIGHT_BITS-1:0] weight_bits;
  logic [WEIGHT_W-1:0] weight_q[ST_WEIGHT:ST_OUT-1];
  logic unused_product_bits;

  // Register the inputs of enabled antennas
  always_ff @(posedge clk) begin
    for (int unsigned a = 0; a < NUM_ANT; a++) begin
      bin_q[a]  <= ant_mask[a] ? bin_data[a] : '0;
      chan_q[a] <= ant_mask[a] ? chan_data[a] : '0;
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
        .p_re  (num_re[a]),
        .p_im  (num_im[a])
    );

    ck_mul #(
        .A_W(CHAN_W),
        .B_W(CHAN_W)
    ) u_power_re (
        .clk(clk),
        .a  (chan_q[a].re),
        .b  (chan_q[a].re),
        .p  (power_re[a])
    );

    ck_mul #(
        .A_W(CHAN_W),
        .B_W(CHAN_W)
    ) u_power_im (
        .clk(clk),
        .a  (chan_q[a].im),
        .b  (chan_q[a].im),
        .p  (power_im[a])
    );

    always_ff @(posedge clk) begin
      power_q[a] <= POWER_W
          '(fast_add(ADD_MAX_W'($unsigned(power_re[a])), ADD_MAX_W'($unsigned(power_im[a])), 1'b0));
    end
  end

  // Drop three bits of every term
  always_comb begin
    for (int unsigned a = 0; a < MAX_ANT; a++) begin
      term_re[a]    = '0;
      term_im[a]    = '0;
      term_power[a] = '0;
    end
    for (int unsigned a = 0; a < NUM_ANT; a++) begin
      term_re[a]    = TERM_W'(num_re[a] >>> DROP_BITS);
      term_im[a]    = TERM_W'(num_im[a] >>> DROP_BITS);
      term_power[a] = POWER_TERM_W'(power_q[a] >> DROP_BITS);
    end
  end

  // Sum the antennas in two levels
  always_ff @(posedge clk) begin
    for (int unsigned h = 0; h < 2; h++) begin
      half_re_q[h] <= (TERM_W + 1)'(fast_add(
          ADD_MAX_W'(term_re[2*h]), ADD_MAX_W'(term_re[2*h+1]), 1'b0
      ));
      half_im_q[h] <= (TERM_W + 1)'(fast_add(
          ADD_MAX_W'(term_im[2*h]), ADD_MAX_W'(term_im[2*h+1]), 1'b0
      ));
      half_power_q[h] <= (POWER_TERM_W + 1)'(fast_add(
          ADD_MAX_W'(term_power[2*h]), ADD_MAX_W'(term_power[2*h+1]), 1'b0
      ));
    end
  end

  always_ff @(posedge clk) begin
    num_re_q <= NUM_W'(fast_add(ADD_MAX_W'(half_re_q[0]), ADD_MAX_W'(half_re_q[1]), 1'b0));
    num_im_q <= NUM_W'(fast_add(ADD_MAX_W'(half_im_q[0]), ADD_MAX_W'(half_im_q[1]), 1'b0));
    den_q    <= DEN_W'(fast_add(ADD_MAX_W'(half_power_q[0]), ADD_MAX_W'(half_power_q[1]), 1'b0));
  end

  // Find the exponent of the power
  always_ff @(posedge clk) begin
    lz_num_re_q     <= num_re_q;
    lz_num_im_q     <= num_im_q;
    lz_den_q        <= den_q;
    lz_q            <= leading_zeros(den_q);
    zero_q[ST_ZERO] <= den_q == '0;
    for (int unsigned s = ST_ZERO + 1; s <= ST_ROUND; s++) begin
      zero_q[s] <= zero_q[s-1];
    end
  end

  // Shift numerator and power by the same amount
  always_ff @(posedge clk) begin
    wide_re_q  <= WIDE_W'(lz_num_re_q) <<< lz_q;
    wide_im_q  <= WIDE_W'(lz_num_im_q) <<< lz_q;
    den_norm_q <= lz_den_q << lz_q;
    shift_lz_q <= lz_q;
  end

  // Take the mantissa, the seed and the clipped numerator
  always_ff @(posedge clk) begin
    mant_q[ST_NORM]  <= den_norm_q[DEN_W-1-:MANT_W];
    seed_q           <= SEED_TABLE[den_norm_q[DEN_W-2-:SEED_INDEX_W]];
    nq_re_q[ST_NORM] <= clip_numerator(wide_re_q);
    nq_im_q[ST_NORM] <= clip_numerator(wide_im_q);
    exponent_q       <= LZ_W'(DEN_W - 1) - shift_lz_q;
    for (int unsigned s = ST_NORM + 1; s <= ST_NORM + 5; s++) begin
      mant_q[s] <= mant_q[s-1];
    end
    for (int unsigned s = ST_NORM + 1; s <= ST_ROTATE; s++) begin
      nq_re_q[s] <= nq_re_q[s-1];
      nq_im_q[s] <= nq_im_q[s-1];
    end
  end

  // Refine the seed, first iteration
  assign mant_signed = $signed({1'b0, mant_q[ST_NORM]});
  assign recip0 = $signed(RECIP_W'(seed_q) << SEED_SHIFT);

  ck_mul #(
      .A_W(RECIP_W),
      .B_W(RECIP_W)
  ) u_check0 (
      .clk(clk),
      .a  (mant_signed),
      .b  (recip0),
      .p  (check0)
  );

  always_ff @(posedge clk) begin
    error0_q    <= $signed(TWO - RECIP_W'(check0[RECIP_FRAC+RECIP_W-1:RECIP_FRAC]));
    recip0_q[0] <= recip0;
    recip0_q[1] <= recip0_q[0];
    recip0_q[2] <= recip0_q[1];
  end

  ck_mul #(
      .A_W(RECIP_W),
      .B_W(RECIP_W)
  ) u_step0 (
      .clk(clk),
      .a  (recip0_q[2]),
      .b  (error0_q),
      .p  (step0)
  );

  assign recip1 = $signed(step0[RECIP_FRAC+RECIP_W-1:RECIP_FRAC]);

  // Refine the seed, second iteration
  assign mant_late = $signed({1'b0, mant_q[ST_NORM+5]});

  ck_mul #(
      .A_W(RECIP_W),
      .B_W(RECIP_W)
  ) u_check1 (
      .clk(clk),
      .a  (mant_late),
      .b  (recip1),
      .p  (check1)
  );

  always_ff @(posedge clk) begin
    error1_q    <= $signed(TWO - RECIP_W'(check1[RECIP_FRAC+RECIP_W-1:RECIP_FRAC]));
    recip1_q[0] <= recip1;
    recip1_q[1] <= recip1_q[0];
    recip1_q[2] <= recip1_q[1];
  end

  ck_mul #(
      .A_W(RECIP_W),
      .B_W(RECIP_W)
  ) u_step1 (
      .clk(clk),
      .a  (recip1_q[2]),
      .b  (error1_q),
      .p  (step1)
  );

  assign recip2 = $signed(step1[RECIP_FRAC+RECIP_W-1:RECIP_FRAC]);

  // Apply the output scale to the reciprocal
  assign out_scale_signed = $signed({1'b0, out_scale});

  ck_mul #(
      .A_W(RECIP_W),
      .B_W(SCALE_W)
  ) u_gain (
      .clk(clk),
      .a  (recip2),
      .b  (out_scale_signed),
      .p  (gain_prod)
  );

  assign gain = $signed(gain_prod[GAIN_SHIFT+GAIN_W-1:GAIN_SHIFT]);

  // Form the rotation phase of the bin
  always_ff @(posedge clk) begin
    bin_k_q[1] <= bin_k;
    for (int unsigned s = 2; s <= ST_ANGLE_MUL; s++) begin
      bin_k_q[s] <= bin_k_q[s-1];
    end
  end

  ck_mul #(
      .A_W(SLOPE_W),
      .B_W(BIN_K_W)
  ) u_angle (
      .clk(clk),
      .a  (slope),
      .b  (bin_k_q[ST_ANGLE_MUL]),
      .p  (angle_prod)
  );

  always_ff @(posedge clk) begin
    angle_q <= {phase, 8'h80} + $unsigned(ANGLE_FINE_W'(angle_prod));
  end

  ck_sincos u_sincos (
      .clk     (clk),
      .in_phase(angle_q[ANGLE_FINE_W-1-:ANGLE_W]),
      .out_cos (cos_value),
      .out_sin (sin_value)
  );

  // Turn the numerator back by the tracked phase
  ck_cmul #(
      .A_W(NQ_W),
      .B_W(ANGLE_W)
  ) u_rotate (
      .clk   (clk),
      .conj_b(1'b1),
      .a_re  (nq_re_q[ST_ROTATE]),
      .a_im  (nq_im_q[ST_ROTATE]),
      .b_re  (cos_value),
      .b_im  (sin_value),
      .p_re  (rot_re),
      .p_im  (rot_im)
  );

  // Round the rotated numerator half up
  always_ff @(posedge clk) begin
    rotated_re_q <= ROTATED_W'(rot_re >>> ROT_SHIFT) + $signed(
        ROTATED_W'({1'b0, rot_re[ROT_SHIFT-1]})
    );
    rotated_im_q <= ROTATED_W'(rot_im >>> ROT_SHIFT) + $signed(
        ROTATED_W'({1'b0, rot_im[ROT_SHIFT-1]})
    );
  end

  // Multiply by the scaled reciprocal
  ck_mul #(
      .A_W(ROTATED_W),
      .B_W(GAIN_W)
  ) u_out_re (
      .clk(clk),
      .a  (rotated_re_q),
      .b  (gain),
      .p  (out_re)
  );

  ck_mul #(
      .A_W(ROTATED_W),
      .B_W(GAIN_W)
  ) u_out_im (
      .clk(clk),
      .a  (rotated_im_q),
      .b  (gain),
      .p  (out_im)
  );

  // Round half up, then saturate
  always_ff @(posedge clk) begin
    rounded_re_q <= ROUNDED_W'(out_re >>> OUT_SHIFT) + $signed(
        ROUNDED_W'({1'b0, out_re[OUT_SHIFT-1]})
    );
    rounded_im_q <= ROUNDED_W'(out_im >>> OUT_SHIFT) + $signed(
        ROUNDED_W'({1'b0, out_im[OUT_SHIFT-1]})
    );
  end

  always_ff @(posedge clk) begin
    if (zero_q[ST_ROUND]) begin
      lane.i <= '0;
      lane.q <= '0;
    end else begin
      lane.i <= clip_output(rounded_re_q);
      lane.q <= clip_output(rounded_im_q);
    end
    lane.weight <= weight_q[ST_OUT-1];
  end

  // Scale the power into the weight
  assign weight_scale_signed = $signed({1'b0, weight_scale});

  ck_mul #(
      .A_W(RECIP_W),
      .B_W(SCALE_W)
  ) u_weight (
      .clk(clk),
      .a  (mant_signed),
      .b  (weight_scale_signed),
      .p  (weight_prod)
  );

  always_ff @(posedge clk) begin
    weight_shift_q <= WEIGHT_SHIFT_W'(WEIGHT_BIAS) - $signed(WEIGHT_SHIFT_W'(exponent_q)) -
        $signed(WEIGHT_SHIFT_W'({block_exp, 1'b0}));
  end

  always_ff @(posedge clk) begin
    weight_full_q   <= weight_shift_q <= 0;
    weight_empty_q  <= weight_shift_q >= WEIGHT_LIMIT;
    weight_amount_q <= WEIGHT_AMOUNT_W'($unsigned(weight_shift_q));
  end

  assign weight_bits = weight_prod[WEIGHT_BITS-1:0] >> weight_amount_q;

  always_ff @(posedge clk) begin
    if (zero_q[ST_WEIGHT-1] || weight_empty_q) begin
      weight_q[ST_WEIGHT] <= '0;
    end else if (weight_full_q) begin
      weight_q[ST_WEIGHT] <= weight_prod == '0 ? '0 : '1;
    end else if (weight_bits[WEIGHT_BITS-1:WEIGHT_W] != '0) begin
      weight_q[ST_WEIGHT] <= '1;
    end else begin
      weight_q[ST_WEIGHT] <= weight_bits[WEIGHT_W-1:0];
    end
    for (int unsigned s = ST_WEIGHT + 1; s <= ST_OUT - 1; s++) begin
      weight_q[s] <= weight_q[s-1];
    end
  end

  // Product bits below the rounding point or above the proven range
  assign unused_product_bits = ^{
    den_norm_q[DEN_W-MANT_W-1:0],
    check0[NR_PROD_W-1:RECIP_FRAC+RECIP_W],
    check0[RECIP_FRAC-1:0],
    step0[NR_PROD_W-1:RECIP_FRAC+RECIP_W],
    step0[RECIP_FRAC-1:0],
    check1[NR_PROD_W-1:RECIP_FRAC+RECIP_W],
    check1[RECIP_FRAC-1:0],
    step1[NR_PROD_W-1:RECIP_FRAC+RECIP_W],
    step1[RECIP_FRAC-1:0],
    gain_prod[GAIN_PROD_W-1:GAIN_SHIFT+GAIN_W],
    gain_prod[GAIN_SHIFT-1:0],
    angle_prod[ANGLE_PROD_W-1:ANGLE_FINE_W],
    angle_q[ANGLE_FINE_W-ANGLE_W-1:0]
  };

endmodule
