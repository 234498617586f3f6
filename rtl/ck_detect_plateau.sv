// Delay-and-correlate plateau decision

module ck_detect_plateau
  import ck_pkg::*;
  import ck_detect_pkg::*;
  import ck_arith_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_BUILD
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              in_valid,
    input  ck_sample_pair_t                   in_data      [CFG.num_ant],
    input  ck_sample_pair_t                   in_lag       [CFG.num_ant],
    input  logic            [            7:0] plateau_frac,
    output logic            [   DET_RW_W-1:0] window_energy[          2],
    output logic                              plat_valid,
    output logic            [            1:0] plat,
    output logic signed     [    DET_P_W-1:0] plat_p_re    [          2],
    output logic signed     [    DET_P_W-1:0] plat_p_im    [          2],
    output logic            [DET_SHIFT_W-1:0] plat_shift   [          2]
);

  localparam int unsigned NUM_ANT = CFG.num_ant;
  localparam int unsigned PROD_W = 2 * SAMPLE_W + 1;
  localparam int unsigned SUM_W = PROD_W + 2;
  localparam int unsigned HAT_W = SUM_W - DET_PRODUCT_SHIFT;
  localparam int unsigned DIFF_W = HAT_W + 1;
  localparam int unsigned PAIR_DIFF_W = DIFF_W + 1;
  localparam int unsigned R_W = DET_R_W;
  localparam int unsigned SQUARE_W = 2 * DET_NORM_P_W;
  localparam int unsigned POWER_W = SQUARE_W + 1;
  localparam int unsigned FRAC_W = 9;
  localparam logic [POWER_W-1:0] POWER_MAX = POWER_W'(1) << (2 * DET_NORM_P_W - 1);
  localparam int unsigned ENERGY_SQ_W = SQUARE_W - 1;
  localparam int unsigned THRESH_W = FRAC_W + ENERGY_SQ_W;
  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1) <<< (DET_PRODUCT_SHIFT - 1);

  // Cycles after the pair was presented to the detector, whose input stage is cycle 1
  localparam int unsigned PROD_STAGE = 1 + CMUL_LATENCY;
  localparam int unsigned HAT_STAGE = PROD_STAGE + 3;
  localparam int unsigned PAIR_STAGE = HAT_STAGE + 2;
  localparam int unsigned P_STAGE = PAIR_STAGE + 2;
  localparam int unsigned SHIFT_STAGE = P_STAGE + 1;
  localparam int unsigned SQUARE_STAGE = SHIFT_STAGE + 1 + MUL_LATENCY;
  localparam int unsigned POWER_STAGE = SQUARE_STAGE + 1;
  localparam int unsigned THRESH_STAGE = SQUARE_STAGE + MUL_LATENCY;
  localparam int unsigned DECIDE_STAGE = THRESH_STAGE + 1;
  localparam int unsigned OUT_STAGE = DET_DECISION_STAGE;
  localparam int unsigned WAIT_CYCLES = OUT_STAGE - DECIDE_STAGE + 1;
  localparam int unsigned GROUPS = (NUM_ANT + 1) / 2;

  // Bit c is the valid of the pair in cycle c
  logic [OUT_STAGE:2] valid_q;

  // Products and energies
  logic signed [PROD_W-1:0] lag_re[NUM_ANT][2];
  logic signed [PROD_W-1:0] lag_im[NUM_ANT][2];
  logic signed [PROD_W-1:0] energy[NUM_ANT][2];
  logic signed [PROD_W-1:0] energy_im[NUM_ANT][2];
  logic signed [SUM_W-1:0] group_re_q[GROUPS][2];
  logic signed [SUM_W-1:0] group_im_q[GROUPS][2];
  logic signed [SUM_W-1:0] group_e_q[GROUPS][2];
  logic signed [SUM_W-1:0] sum_re_q[2];
  logic signed [SUM_W-1:0] sum_im_q[2];
  logic signed [SUM_W-1:0] sum_e_q[2];
  logic signed [HAT_W-1:0] hat_re_q[2];
  logic signed [HAT_W-1:0] hat_im_q[2];
  logic signed [HAT_W-1:0] hat_e_q[2];

  // Window delay lines and running sums
  logic signed [HAT_W-1:0] line_re_q[DET_LINE_PAIRS][2];
  logic signed [HAT_W-1:0] line_im_q[DET_LINE_PAIRS][2];
  logic signed [HAT_W-1:0] line_e_q[2*DET_LINE_PAIRS][2];
  logic signed [DIFF_W-1:0] diff_re_q[2];
  logic signed [DIFF_W-1:0] diff_im_q[2];
  logic signed [DIFF_W-1:0] diff_e_q[2];
  logic signed [DIFF_W-1:0] diff_r_q[2];
  logic signed [PAIR_DIFF_W-1:0] pair_re_q;
  logic signed [PAIR_DIFF_W-1:0] pair_im_q;
  logic signed [PAIR_DIFF_W-1:0] pair_e_q;
  logic signed [PAIR_DIFF_W-1:0] pair_r_q;
  logic signed [DIFF_W-1:0] first_re_q;
  logic signed [DIFF_W-1:0] first_im_q;
  logic signed [DIFF_W-1:0] first_e_q;
  logic signed [DIFF_W-1:0] first_r_q;
  logic signed [DET_P_W-1:0] p_re_q[2];
  logic signed [DET_P_W-1:0] p_im_q[2];
  logic [DET_RW_W-1:0] rw_q[2];
  logic signed [DET_R_W-1:0] rw_sum[2];
  logic signed [DET_R_W-1:0] r_sum[2];

  // Normalization
  logic [R_W-1:0] r_q[2];
  logic [R_W-1:0] r_d_q[2];
  logic [DET_SHIFT_W-1:0] shift_q[2];
  logic signed [DET_P_W-1:0] p_re_d2_q[2];
  logic signed [DET_P_W-1:0] p_im_d2_q[2];
  logic signed [DET_NORM_P_W-1:0] pn_re_q[2];
  logic signed [DET_NORM_P_W-1:0] pn_im_q[2];
  logic signed [DET_NORM_P_W-1:0] rn_q[2];
  logic signed [SQUARE_W-1:0] sq_re[2];
  logic signed [SQUARE_W-1:0] sq_im[2];
  logic signed [SQUARE_W-1:0] sq_r[2];
  logic [POWER_W-1:0] power_q[2];
  logic [POWER_W-1:0] power_d_q[2];
  logic signed [THRESH_W-1:0] thresh[2];
  logic [7:0] frac_q;
  logic [1:0] decided_q[WAIT_CYCLES];

  // Output delay of the sums and shifts
  logic signed [DET_P_W-1:0] p_re_pipe_q[OUT_STAGE-SHIFT_STAGE][2];
  logic signed [DET_P_W-1:0] p_im_pipe_q[OUT_STAGE-SHIFT_STAGE][2];
  logic [DET_SHIFT_W-1:0] shift_pipe_q[OUT_STAGE-SHIFT_STAGE][2];

  // Advance the valid bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[OUT_STAGE-1:2], in_valid};
    end
  end

  // Multiply each sample by its lagged sample and by itself
  for (genvar a = 0; a < NUM_ANT; a++) begin : g_ant
    for (genvar j = 0; j < 2; j++) begin : g_sample
      ck_cmul #(
          .A_W(SAMPLE_W),
          .B_W(SAMPLE_W)
      ) u_lag (
          .clk   (clk),
          .conj_b(1'b1),
          .a_re  (in_data[a][j].re),
          .a_im  (in_data[a][j].im),
          .b_re  (in_lag[a][j].re),
          .b_im  (in_lag[a][j].im),
          .p_re  (lag_re[a][j]),
          .p_im  (lag_im[a][j])
      );

      ck_cmul #(
          .A_W(SAMPLE_W),
          .B_W(SAMPLE_W)
      ) u_energy (
          .clk   (clk),
          .conj_b(1'b1),
          .a_re  (in_data[a][j].re),
          .a_im  (in_data[a][j].im),
          .b_re  (in_data[a][j].re),
          .b_im  (in_data[a][j].im),
          .p_re  (energy[a][j]),
          .p_im  (energy_im[a][j])
      );
    end
  end

  // Sum over antennas, two at a time, then the groups
  // The pair sums use the prefix adder because they follow the products'
  // final adders in the same cycle.
  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < 2; j++) begin
      for (int unsigned g = 0; g < GROUPS; g++) begin
        group_re_q[g][j] <= SUM_W'(fast_add(
            ADD_MAX_W'(lag_re[2*g][j]),
            2 * g + 1 < NUM_ANT ? ADD_MAX_W'(lag_re[2*g+1][j]) : '0,
            1'b0
        ));
        group_im_q[g][j] <= SUM_W'(fast_add(
            ADD_MAX_W'(lag_im[2*g][j]),
            2 * g + 1 < NUM_ANT ? ADD_MAX_W'(lag_im[2*g+1][j]) : '0,
            1'b0
        ));
        group_e_q[g][j] <= SUM_W'(fast_add(
            ADD_MAX_W'(energy[2*g][j]),
            2 * g + 1 < NUM_ANT ? ADD_MAX_W'(energy[2*g+1][j]) : '0,
            1'b0
        ));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < 2; j++) begin
      logic signed [SUM_W-1:0] total_re;
      logic signed [SUM_W-1:0] total_im;
      logic signed [SUM_W-1:0] total_e;
      total_re = '0;
      total_im = '0;
      total_e  = '0;
      for (int unsigned g = 0; g < GROUPS; g++) begin
        total_re += group_re_q[g][j];
        total_im += group_im_q[g][j];
        total_e += group_e_q[g][j];
      end
      sum_re_q[j] <= total_re;
      sum_im_q[j] <= total_im;
      sum_e_q[j]  <= total_e;
    end
  end

  // Round by the product shift
  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < 2; j++) begin
      hat_re_q[j] <= HAT_W'((sum_re_q[j] + ROUND_HALF) >>> DET_PRODUCT_SHIFT);
      hat_im_q[j] <= HAT_W'((sum_im_q[j] + ROUND_HALF) >>> DET_PRODUCT_SHIFT);
      hat_e_q[j]  <= HAT_W'((sum_e_q[j] + ROUND_HALF) >>> DET_PRODUCT_SHIFT);
    end
  end

  // Keep 64 samples of rounded terms and 128 of energies, and form the window differences
  // The delay lines are reset so that the running sums start from an empty window.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < DET_LINE_PAIRS; i++) begin
        line_re_q[i] <= '{default: '0};
        line_im_q[i] <= '{default: '0};
      end
      for (int unsigned i = 0; i < 2 * DET_LINE_PAIRS; i++) begin
        line_e_q[i] <= '{default: '0};
      end
      diff_re_q <= '{default: '0};
      diff_im_q <= '{default: '0};
      diff_e_q  <= '{default: '0};
      diff_r_q  <= '{default: '0};
    end else if (valid_q[HAT_STAGE]) begin
      line_re_q[0] <= hat_re_q;
      line_im_q[0] <= hat_im_q;
      line_e_q[0]  <= hat_e_q;
      for (int unsigned i = 1; i < DET_LINE_PAIRS; i++) begin
        line_re_q[i] <= line_re_q[i-1];
        line_im_q[i] <= line_im_q[i-1];
      end
      for (int unsigned i = 1; i < 2 * DET_LINE_PAIRS; i++) begin
        line_e_q[i] <= line_e_q[i-1];
      end
      for (int unsigned j = 0; j < 2; j++) begin
        diff_re_q[j] <= DIFF_W'(hat_re_q[j]) - DIFF_W'(line_re_q[DET_LINE_PAIRS-1][j]);
        diff_im_q[j] <= DIFF_W'(hat_im_q[j]) - DIFF_W'(line_im_q[DET_LINE_PAIRS-1][j]);
        diff_e_q[j]  <= DIFF_W'(hat_e_q[j]) - DIFF_W'(line_e_q[DET_LINE_PAIRS-1][j]);
        diff_r_q[j]  <= DIFF_W'(hat_e_q[j]) - DIFF_W'(line_e_q[2*DET_LINE_PAIRS-1][j]);
      end
    end
  end

  // Add the pair's differences, zero when no pair is present
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_re_q <= '0;
      pair_im_q <= '0;
      pair_e_q  <= '0;
      pair_r_q  <= '0;
    end else if (valid_q[PAIR_STAGE-1]) begin
      pair_re_q <= PAIR_DIFF_W'(diff_re_q[0]) + PAIR_DIFF_W'(diff_re_q[1]);
      pair_im_q <= PAIR_DIFF_W'(diff_im_q[0]) + PAIR_DIFF_W'(diff_im_q[1]);
      pair_e_q  <= PAIR_DIFF_W'(diff_e_q[0]) + PAIR_DIFF_W'(diff_e_q[1]);
      pair_r_q  <= PAIR_DIFF_W'(diff_r_q[0]) + PAIR_DIFF_W'(diff_r_q[1]);
    end else begin
      pair_re_q <= '0;
      pair_im_q <= '0;
      pair_e_q  <= '0;
      pair_r_q  <= '0;
    end
  end

  always_ff @(posedge clk) begin
    first_re_q <= diff_re_q[0];
    first_im_q <= diff_im_q[0];
    first_e_q  <= diff_e_q[0];
    first_r_q  <= diff_r_q[0];
  end

  // Run the window sums
  ck_detect_window_sum #(
      .DIFF_W(DIFF_W),
      .SUM_W (DET_P_W)
  ) u_sum_re (
      .clk       (clk),
      .rst_n     (rst_n),
      .pair_diff (pair_re_q),
      .first_diff(first_re_q),
      .sum_first (p_re_q[0]),
      .sum_second(p_re_q[1])
  );

  ck_detect_window_sum #(
      .DIFF_W(DIFF_W),
      .SUM_W (DET_P_W)
  ) u_sum_im (
      .clk       (clk),
      .rst_n     (rst_n),
      .pair_diff (pair_im_q),
      .first_diff(first_im_q),
      .sum_first (p_im_q[0]),
      .sum_second(p_im_q[1])
  );

  ck_detect_window_sum #(
      .DIFF_W(DIFF_W),
      .SUM_W (DET_R_W)
  ) u_sum_e (
      .clk       (clk),
      .rst_n     (rst_n),
      .pair_diff (pair_e_q),
      .first_diff(first_e_q),
      .sum_first (rw_sum[0]),
      .sum_second(rw_sum[1])
  );

  ck_detect_window_sum #(
      .DIFF_W(DIFF_W),
      .SUM_W (DET_R_W)
  ) u_sum_r (
      .clk       (clk),
      .rst_n     (rst_n),
      .pair_diff (pair_r_q),
      .first_diff(first_r_q),
      .sum_first (r_sum[0]),
      .sum_second(r_sum[1])
  );

  // Window sums of energy are never negative
  for (genvar j = 0; j < 2; j++) begin : g_energy_sum
    assign rw_q[j] = DET_RW_W'($unsigned(rw_sum[j]));
    assign r_q[j]  = $unsigned(r_sum[j]);
  end

  assign window_energy = rw_q;

  // Choose the block shift from the energy
  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < 2; j++) begin
      shift_q[j] <= norm_shift(32'(r_q[j]), DET_NORM_W);
    end
    r_d_q <= r_q;
    p_re_d2_q <= p_re_q;
    p_im_d2_q <= p_im_q;
  end

  // Shift to the squaring width
  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < 2; j++) begin
      rn_q[j] <= $signed(DET_NORM_P_W'(r_d_q[j] >> shift_q[j]));
      pn_re_q[j] <= DET_NORM_P_W'(p_re_d2_q[j] >>> shift_q[j]);
      pn_im_q[j] <= DET_NORM_P_W'(p_im_d2_q[j] >>> shift_q[j]);
    end
    frac_q <= plateau_frac;
  end

  // Square the correlation and the energy
  for (genvar j = 0; j < 2; j++) begin : g_square
    ck_mul #(
        .A_W(DET_NORM_P_W),
        .B_W(DET_NORM_P_W)
    ) u_sq_re (
        .clk(clk),
        .a  (pn_re_q[j]),
        .b  (pn_re_q[j]),
        .p  (sq_re[j])
    );

    ck_mul #(
        .A_W(DET_NORM_P_W),
        .B_W(DET_NORM_P_W)
    ) u_sq_im (
        .clk(clk),
        .a  (pn_im_q[j]),
        .b  (pn_im_q[j]),
        .p  (sq_im[j])
    );

    ck_mul #(
        .A_W(DET_NORM_P_W),
        .B_W(DET_NORM_P_W)
    ) u_sq_r (
        .clk(clk),
        .a  (rn_q[j]),
        .b  (rn_q[j]),
        .p  (sq_r[j])
    );

    // Scale the squared energy by the plateau fraction
    // The squared energy stays below 2^(2 DET_NORM_W), so its top bit is dropped.
    ck_mul #(
        .A_W(FRAC_W),
        .B_W(ENERGY_SQ_W)
    ) u_thresh (
        .clk(clk),
        .a  ($signed({1'b0, frac_q})),
        .b  (ENERGY_SQ_W'(sq_r[j])),
        .p  (thresh[j])
    );

    always_ff @(posedge clk) begin
      power_q[j]   <= POWER_W'($unsigned(sq_re[j])) + POWER_W'($unsigned(sq_im[j]));
      power_d_q[j] <= power_q[j];
    end
  end

  // Compare the power with the threshold, then wait for the confirm path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided_q <= '{default: '0};
    end else begin
      for (int unsigned j = 0; j < 2; j++) begin
        decided_q[0][j] <= $signed(THRESH_W'(power_d_q[j])) > (thresh[j] >>> DET_PLATEAU_SHIFT);
      end
      for (int unsigned i = 1; i < WAIT_CYCLES; i++) begin
        decided_q[i] <= decided_q[i-1];
      end
    end
  end

  assign plat = decided_q[WAIT_CYCLES-1];

  // Delay the sums and shifts to the decision
  always_ff @(posedge clk) begin
    p_re_pipe_q[0]  <= p_re_d2_q;
    p_im_pipe_q[0]  <= p_im_d2_q;
    shift_pipe_q[0] <= shift_q;
    for (int unsigned i = 1; i < OUT_STAGE - SHIFT_STAGE; i++) begin
      p_re_pipe_q[i]  <= p_re_pipe_q[i-1];
      p_im_pipe_q[i]  <= p_im_pipe_q[i-1];
      shift_pipe_q[i] <= shift_pipe_q[i-1];
    end
  end

  assign plat_valid = valid_q[OUT_STAGE];
  assign plat_p_re  = p_re_pipe_q[OUT_STAGE-SHIFT_STAGE-1];
  assign plat_p_im  = p_im_pipe_q[OUT_STAGE-SHIFT_STAGE-1];
  assign plat_shift = shift_pipe_q[OUT_STAGE-SHIFT_STAGE-1];

  // Parameter checks
  if (DECIDE_STAGE + 1 > DET_DECISION_STAGE) begin : g_stage_check
    $error("ck_detect_plateau: the decision is later than DET_DECISION_STAGE");
  end

  // Assertions
`ifndef SYNTHESIS
  for (genvar a = 0; a < NUM_ANT; a++) begin : g_energy_check
    for (genvar j = 0; j < 2; j++) begin : g_sample_check
      property p_energy_real;
        @(posedge clk) disable iff (!rst_n) energy_im[a][j] == '0;
      endproperty
      assert property (p_energy_real)
      else $error("ck_detect_plateau: sample energy has an imaginary part");
    end
  end

  for (genvar j = 0; j < 2; j++) begin : g_square_check
    property p_energy_square_fits;
      @(posedge clk) disable iff (!rst_n)
        valid_q[SQUARE_STAGE] |-> sq_r[j][SQUARE_W-1:ENERGY_SQ_W-1] == '0;
    endproperty
    assert property (p_energy_square_fits)
    else $error("ck_detect_plateau: squared energy exceeds its width");
  end

  property p_power_bounded;
    @(posedge clk) disable iff (!rst_n) valid_q[POWER_STAGE] |-> power_q[0] <= POWER_MAX;
  endproperty
  assert property (p_power_bounded)
  else $error("ck_detect_plateau: normalized correlation out of range");
`endif

endmodule
