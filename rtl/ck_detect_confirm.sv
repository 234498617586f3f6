// Short-sequence confirm correlator

module ck_detect_confirm
  import ck_pkg::*;
  import ck_detect_pkg::*;
  import ck_arith_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_BUILD
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    input  ck_sample_t                    window       [CFG.num_ant][DET_LAG+2],
    input  det_triple_t                   window_triple[CFG.num_ant][DET_LAG+2],
    input  logic           [DET_RW_W-1:0] window_energy[          2],
    input  ck_short_coef_t                short_coef,
    input  logic           [         7:0] confirm_frac,
    output logic           [         1:0] conf
);

  localparam int unsigned NUM_ANT = CFG.num_ant;
  localparam int unsigned TERM_W = SAMPLE_W + 3;
  localparam int unsigned TERM_LOW_W = TERM_W / 2;
  localparam int unsigned PART_A_W = TERM_W + 2;
  localparam int unsigned PART_B_W = PART_A_W + 2;
  localparam int unsigned GROUPS_A = DET_HALF_TAPS / 2;
  localparam int unsigned GROUPS_B = GROUPS_A / 4;
  localparam int unsigned NORM_F_W = DET_NORM_W + 1;
  localparam int unsigned SQUARE_W = 2 * NORM_F_W;
  localparam int unsigned SQUARE_USED_W = SQUARE_W - 3;
  localparam int unsigned HALF_SUM_W = SQUARE_USED_W + 1;
  localparam int unsigned ANT_SUM_W = HALF_SUM_W + 1;
  localparam int unsigned CORR_SUM_W = ANT_SUM_W + 2;
  localparam int unsigned FQ_W = 9 + DET_COEF_POWER_W + 1;
  localparam int unsigned FQ_USED_W = FQ_W - 1;
  localparam int unsigned THRESH_W = FQ_USED_W + NORM_F_W;
  localparam int unsigned COUNT_GROUP = 16;
  localparam int unsigned NUM_CODES = 2 * SHORT_LEN;
  localparam int unsigned COUNT_GROUPS = NUM_CODES / COUNT_GROUP;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned NEGATIVES_W = 5;

  // Cycles after the pair was presented to the detector, whose input stage is cycle 1
  localparam int unsigned F_STAGE = 4;
  localparam int unsigned ENERGY_STAGE = 11;
  localparam int unsigned SHIFT_STAGE = ENERGY_STAGE + 1;
  localparam int unsigned NORM_STAGE = SHIFT_STAGE + 1;
  localparam int unsigned SQUARE_STAGE = NORM_STAGE + MUL_LATENCY;
  localparam int unsigned CORR_STAGE = SQUARE_STAGE + 4;
  localparam int unsigned OUT_STAGE = CORR_STAGE + 1;
  localparam int unsigned GROUPS = (NUM_ANT + 1) / 2;
  localparam int unsigned F_DELAY = SHIFT_STAGE - F_STAGE;

  // Table copy with each code twice, for the low and the high term bits
  typedef logic [1:0][1:0][COEF_CODE_W-1:0] split_tap_t;
  typedef split_tap_t [SHORT_LEN-1:0] split_coef_t;

  // Correlator sums per antenna, sample, half and component
  logic signed [PART_A_W-1:0] part_a_q[NUM_ANT][2][2][2][GROUPS_A];
  logic signed [PART_B_W-1:0] part_b_q[NUM_ANT][2][2][2][GROUPS_B];
  logic signed [DET_CORR_W-1:0] corr_sum[NUM_ANT][2][2][2];
  logic signed [DET_CORR_W-1:0] corr_q[F_DELAY+1][NUM_ANT][2][2][2];

  // Normalization and squares
  logic [DET_SHIFT_W-1:0] even_shift_q[2];
  logic [DET_RW_W-1:0] energy_q[2];
  logic signed [NORM_F_W-1:0] norm_f_q[NUM_ANT][2][2][2];
  logic signed [NORM_F_W-1:0] norm_e_q[2];
  logic signed [SQUARE_W-1:0] square[NUM_ANT][2][2][2];
  logic [HALF_SUM_W-1:0] half_sum_q[NUM_ANT][2][2];
  logic [ANT_SUM_W-1:0] ant_sum_q[NUM_ANT][2];
  logic [CORR_SUM_W-1:0] group_sum_q[GROUPS][2];
  logic [CORR_SUM_W-1:0] corr_sum_q[2];

  // Threshold
  ck_short_coef_t coef_q;
  (* keep *) split_coef_t part_coef_q[NUM_ANT][2][2];
  logic [NEGATIVES_W-1:0] negatives_q[2][2][GROUPS_B];
  logic [COUNT_GROUP:0] count_part_q[COUNT_GROUPS];
  logic [COUNT_W-1:0] count_q;
  logic [DET_COEF_POWER_W-1:0] coef_power_q;
  logic [7:0] frac_q;
  logic signed [FQ_W-1:0] frac_power;
  logic signed [THRESH_W-1:0] thresh;
  logic signed [THRESH_W-1:0] thresh_q[2];
  logic signed [THRESH_W-1:0] thresh_d_q[2];
  logic signed [THRESH_W-1:0] thresh_d2_q[2];
  logic signed [THRESH_W-1:0] thresh_d3_q[2];
  logic [OUT_STAGE:2] valid_q;

  // Select x or 3x for a coefficient code and invert it when the product is negative
  // The inversion leaves out the +1 of the negation; the second-level sums add it back as a count.
  // The low bits take their select from the low copy of the code and the high bits from the high
  // copy, so that no table register drives a whole term.
  function automatic logic signed [TERM_W-1:0] term(
      input logic [1:0][COEF_CODE_W-1:0] code, input logic signed [SAMPLE_W-1:0] x,
      input logic signed [DET_TRIPLE_W-1:0] x3, input logic flip);
    logic [TERM_W-1:0] single;
    logic [TERM_W-1:0] triple;
    logic [TERM_W-1:0] result;
    single = TERM_W'(x);
    triple = TERM_W'(x3);
    for (int unsigned i = 0; i < TERM_W; i++) begin
      logic [COEF_CODE_W-1:0] select;
      select = i < TERM_LOW_W ? code[0] : code[1];
      result[i] = (select[0] ? triple[i] : single[i]) ^ select[1] ^ flip;
    end
    return $signed(result);
  endfunction

  // Sum the four inverted products of two taps
  // The real part is q.re x.re + q.im x.im and the imaginary part q.re x.im - q.im x.re.
  // The four rows are compressed three into two before one prefix add,
  // because the plain sum behind the wide coefficient fanout misses the clock.
  function automatic logic signed [PART_A_W-1:0] group(
      input split_tap_t first_code, input split_tap_t second_code, input ck_sample_t first,
      input ck_sample_t second, input det_triple_t first_triple, input det_triple_t second_triple,
      input logic imaginary);
    logic [3:0][PART_A_W-1:0] rows;
    logic [PART_A_W-1:0] sum_first;
    logic [PART_A_W-1:0] carry_first;
    logic [PART_A_W-1:0] sum_second;
    logic [PART_A_W-1:0] carry_second;

    // Select the four terms
    if (imaginary) begin
      rows[0] = PART_A_W'(term(first_code[0], first.im, first_triple.im, 1'b0));
      rows[1] = PART_A_W'(term(first_code[1], first.re, first_triple.re, 1'b1));
      rows[2] = PART_A_W'(term(second_code[0], second.im, second_triple.im, 1'b0));
      rows[3] = PART_A_W'(term(second_code[1], second.re, second_triple.re, 1'b1));
    end else begin
      rows[0] = PART_A_W'(term(first_code[0], first.re, first_triple.re, 1'b0));
      rows[1] = PART_A_W'(term(first_code[1], first.im, first_triple.im, 1'b0));
      rows[2] = PART_A_W'(term(second_code[0], second.re, second_triple.re, 1'b0));
      rows[3] = PART_A_W'(term(second_code[1], second.im, second_triple.im, 1'b0));
    end

    // Compress the rows
    sum_first = rows[0] ^ rows[1] ^ rows[2];
    carry_first = ((rows[0] & rows[1]) | (rows[0] & rows[2]) | (rows[1] & rows[2])) << 1;
    sum_second = sum_first ^ carry_first ^ rows[3];
    carry_second = ((sum_first & carry_first) | (sum_first & rows[3]) | (carry_first & rows[3])) << 1;

    // Add the last pair
    return $signed(PART_A_W'(fast_add(ADD_MAX_W'(sum_second), ADD_MAX_W'(carry_second), 1'b0)));
  endfunction

  // Count the negative products of one group of two taps
  function automatic logic [2:0] negatives(input logic [1:0][COEF_CODE_W-1:0] first,
                                           input logic [1:0][COEF_CODE_W-1:0] second,
                                           input logic imaginary);
    logic [2:0] count;
    count = 3'(first[0][1]) + 3'(second[0][1]);
    if (imaginary) begin
      count += 3'(!first[1][1]) + 3'(!second[1][1]);
    end else begin
      count += 3'(first[1][1]) + 3'(second[1][1]);
    end
    return count;
  endfunction

  // Advance the valid bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[OUT_STAGE-1:2], in_valid};
    end
  end

  // Register the table and count its negative products per second-level group
  always_ff @(posedge clk) begin
    coef_q <= short_coef;
    for (int unsigned h = 0; h < 2; h++) begin
      for (int unsigned c = 0; c < 2; c++) begin
        for (int unsigned g = 0; g < GROUPS_B; g++) begin
          logic [NEGATIVES_W-1:0] count;
          count = '0;
          for (int unsigned i = 0; i < 4; i++) begin
            int unsigned k;
            k = h * DET_HALF_TAPS + 8 * g + 2 * i;
            count += NEGATIVES_W'(negatives(coef_q[k], coef_q[k+1], c[0]));
          end
          negatives_q[h][c][g] <= count;
        end
      end
    end
  end

  // Correlate two taps per first-level group
  for (genvar a = 0; a < NUM_ANT; a++) begin : g_ant
    for (genvar j = 0; j < 2; j++) begin : g_sample
      localparam int unsigned FIRST = 1 + j;

      // Give each sample and part its own copy of the table, each code twice
      // One shared copy drives every term select of all antennas and samples,
      // and its fanout alone took a third of the cycle. The keep attribute
      // stops synthesis from merging the equal copies.
      always_ff @(posedge clk) begin
        for (int unsigned c = 0; c < 2; c++) begin
          for (int unsigned k = 0; k < SHORT_LEN; k++) begin
            for (int unsigned m = 0; m < 2; m++) begin
              part_coef_q[a][j][c][k][m] <= {2{short_coef[k][m]}};
            end
          end
        end
      end

      for (genvar h = 0; h < 2; h++) begin : g_half
        for (genvar c = 0; c < 2; c++) begin : g_part
          always_ff @(posedge clk) begin
            for (int unsigned g = 0; g < GROUPS_A; g++) begin
              int unsigned k;
              k = h * DET_HALF_TAPS + 2 * g;
              part_a_q[a][j][h][c][g] <= group(
                  part_coef_q[a][j][c][k],
                  part_coef_q[a][j][c][k+1],
                  window[a][FIRST+k],
                  window[a][FIRST+k+1],
                  window_triple[a][FIRST+k],
                  window_triple[a][FIRST+k+1],
                  c[0]
              );
            end
          end

          // Add groups of four with their negation count, then the last four
          always_ff @(posedge clk) begin
            for (int unsigned g = 0; g < GROUPS_B; g++) begin
              part_b_q[a][j][h][c][g] <= PART_B_W'(part_a_q[a][j][h][c][4*g])
                  + PART_B_W'(part_a_q[a][j][h][c][4*g+1])
                  + PART_B_W'(part_a_q[a][j][h][c][4*g+2])
                  + PART_B_W'(part_a_q[a][j][h][c][4*g+3])
                  + $signed(PART_B_W'(negatives_q[h][c][g]));
            end
          end

          assign corr_sum[a][j][h][c] = DET_CORR_W'(part_b_q[a][j][h][c][0])
              + DET_CORR_W'(part_b_q[a][j][h][c][1])
              + DET_CORR_W'(part_b_q[a][j][h][c][2])
              + DET_CORR_W'(part_b_q[a][j][h][c][3]);
        end
      end
    end
  end

  // Register the correlations and hold them until the window energy arrives
  always_ff @(posedge clk) begin
    corr_q[0] <= corr_sum;
    for (int unsigned i = 1; i <= F_DELAY; i++) begin
      corr_q[i] <= corr_q[i-1];
    end
  end

  // Choose an even shift from the window energy
  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < 2; j++) begin
      logic [DET_SHIFT_W-1:0] shift;
      shift = norm_shift(32'(window_energy[j]), DET_NORM_W);
      even_shift_q[j] <= shift + DET_SHIFT_W'(shift[0]);
      energy_q[j] <= window_energy[j];
    end
  end

  // Normalize correlations and energy
  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < 2; j++) begin
      norm_e_q[j] <= $signed(NORM_F_W'(energy_q[j] >> even_shift_q[j]));
      for (int unsigned a = 0; a < NUM_ANT; a++) begin
        for (int unsigned h = 0; h < 2; h++) begin
          for (int unsigned c = 0; c < 2; c++) begin
            norm_f_q[a][j][h][c] <= NORM_F_W'(corr_q[F_DELAY][a][j][h][c]
                >>> ((even_shift_q[j] >> 1) + DET_SHIFT_W'(2'd2)));
          end
        end
      end
    end
  end

  // Square the normalized correlations
  for (genvar a = 0; a < NUM_ANT; a++) begin : g_square_ant
    for (genvar j = 0; j < 2; j++) begin : g_square_sample
      for (genvar h = 0; h < 2; h++) begin : g_square_half
        for (genvar c = 0; c < 2; c++) begin : g_square_part
          ck_mul #(
              .A_W(NORM_F_W),
              .B_W(NORM_F_W)
          ) u_square (
              .clk(clk),
              .a  (norm_f_q[a][j][h][c]),
              .b  (norm_f_q[a][j][h][c]),
              .p  (square[a][j][h][c])
          );
        end
      end
    end
  end

  // Sum the squares per half, then per antenna, then over antennas
  // Cauchy-Schwarz keeps every normalized correlation below 1100, so a square fits 21 bits.
  always_ff @(posedge clk) begin
    for (int unsigned a = 0; a < NUM_ANT; a++) begin
      for (int unsigned j = 0; j < 2; j++) begin
        for (int unsigned h = 0; h < 2; h++) begin
          half_sum_q[a][j][h] <= HALF_SUM_W'($unsigned(square[a][j][h][0][SQUARE_USED_W-1:0])) +
              HALF_SUM_W'($unsigned(square[a][j][h][1][SQUARE_USED_W-1:0]));
        end
        ant_sum_q[a][j] <= ANT_SUM_W'(half_sum_q[a][j][0]) + ANT_SUM_W'(half_sum_q[a][j][1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < 2; j++) begin
      for (int unsigned g = 0; g < GROUPS; g++) begin
        group_sum_q[g][j] <= CORR_SUM_W'(ant_sum_q[2*g][j])
            + (2 * g + 1 < NUM_ANT ? CORR_SUM_W'(ant_sum_q[2*g+1][j]) : '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < 2; j++) begin
      logic [CORR_SUM_W-1:0] total;
      total = '0;
      for (int unsigned g = 0; g < GROUPS; g++) begin
        total += group_sum_q[g][j];
      end
      corr_sum_q[j] <= total;
    end
  end

  // Count the magnitude-3 codes of the table
  // The table only changes while the receiver is disabled, so these registers need no valid.
  always_ff @(posedge clk) begin
    for (int unsigned g = 0; g < COUNT_GROUPS; g++) begin
      logic [COUNT_GROUP:0] ones;
      ones = '0;
      for (int unsigned i = 0; i < COUNT_GROUP; i++) begin
        ones += (COUNT_GROUP + 1)'(coef_q[(g*COUNT_GROUP+i)/2][(g*COUNT_GROUP+i)%2][0]);
      end
      count_part_q[g] <= ones;
    end
  end

  always_ff @(posedge clk) begin
    logic [COUNT_W-1:0] total;
    total = '0;
    for (int unsigned g = 0; g < COUNT_GROUPS; g++) begin
      total += COUNT_W'(count_part_q[g]);
    end
    count_q <= total;
    coef_power_q <= DET_COEF_POWER_W'(NUM_CODES) + (DET_COEF_POWER_W'(count_q) << 3);
    frac_q <= confirm_frac;
  end

  ck_mul #(
      .A_W(9),
      .B_W(DET_COEF_POWER_W + 1)
  ) u_frac_power (
      .clk(clk),
      .a  ($signed({1'b0, frac_q})),
      .b  ($signed({1'b0, coef_power_q})),
      .p  (frac_power)
  );

  // Scale the energy by the fraction and the coefficient power
  for (genvar j = 0; j < 2; j++) begin : g_thresh
    logic signed [THRESH_W-1:0] product;

    // The product of fraction and coefficient power stays below 2^19, so its top bit is dropped.
    ck_mul #(
        .A_W(FQ_USED_W),
        .B_W(NORM_F_W)
    ) u_thresh (
        .clk(clk),
        .a  (FQ_USED_W'(frac_power)),
        .b  (norm_e_q[j]),
        .p  (product)
    );

    always_ff @(posedge clk) begin
      thresh_q[j] <= product >>> DET_CONFIRM_SHIFT;
      thresh_d_q[j] <= thresh_q[j];
      thresh_d2_q[j] <= thresh_d_q[j];
      thresh_d3_q[j] <= thresh_d2_q[j];
    end
  end

  assign thresh = thresh_d3_q[0];

  // Compare the correlation with the threshold
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conf <= '0;
    end else begin
      for (int unsigned j = 0; j < 2; j++) begin
        conf[j] <= $signed(THRESH_W'(corr_sum_q[j])) > thresh_d3_q[j];
      end
    end
  end

  // Parameter checks
  if (OUT_STAGE != DET_DECISION_STAGE) begin : g_stage_check
    $error("ck_detect_confirm: the decision is not ready at DET_DECISION_STAGE");
  end

  // Assertions
`ifndef SYNTHESIS
  property p_threshold_positive;
    @(posedge clk) disable iff (!rst_n) valid_q[CORR_STAGE] |-> !thresh[THRESH_W-1];
  endproperty
  assert property (p_threshold_positive)
  else $error("ck_detect_confirm: negative confirm threshold");

  property p_fraction_power_fits;
    @(posedge clk) disable iff (!rst_n) valid_q[SQUARE_STAGE] |-> frac_power[FQ_W-1:FQ_USED_W-1] == '0;
  endproperty
  assert property (p_fraction_power_fits)
  else $error("ck_detect_confirm: fraction times coefficient power exceeds its width");

  for (genvar a = 0; a < NUM_ANT; a++) begin : g_square_check
    for (genvar j = 0; j < 2; j++) begin : g_square_sample_check
      for (genvar h = 0; h < 2; h++) begin : g_square_half_check
        for (genvar c = 0; c < 2; c++) begin : g_square_part_check
          property p_square_fits;
            @(posedge clk) disable iff (!rst_n)
              valid_q[SQUARE_STAGE] |-> square[a][j][h][c][SQUARE_W-1:SQUARE_USED_W] == '0;
          endproperty
          assert property (p_square_fits)
          else $error("ck_detect_confirm: squared correlation exceeds its width");
        end
      end
    end
  end

  property p_energy_normalized;
    @(posedge clk) disable iff (!rst_n) valid_q[NORM_STAGE] |-> !norm_e_q[0][NORM_F_W-1];
  endproperty
  assert property (p_energy_normalized)
  else $error("ck_detect_confirm: normalized energy out of range");
`endif

endmodule
