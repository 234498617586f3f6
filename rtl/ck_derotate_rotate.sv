// Derotator phase and rotation

module ck_derotate_rotate
  import ck_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_BUILD
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    in_valid,
    input  logic            [PIDX_W-1:0]            in_pidx,
    input  ck_sample_pair_t                         in_data   [CFG.num_ant],
    input  logic                                    step_first,
    input  logic                                    step_hit,
    input  logic                                    step_odd,
    input  logic            [ NCO_W-1:0]            step_a,
    input  logic            [ NCO_W-1:0]            step_b,
    input  logic            [       1:0][VER_W-1:0] step_ver,
    output logic                                    rot_valid,
    output logic            [PIDX_W-1:0]            rot_pidx,
    output ck_derot_pair_t                          rot_data  [CFG.num_ant],
    output logic            [       1:0][VER_W-1:0] rot_ver
);

  localparam int unsigned NUM_ANT = CFG.num_ant;
  localparam int unsigned PROD_W = SAMPLE_W + ANGLE_W + 1;
  localparam int unsigned ROUND_SHIFT = ANGLE_W - 2;
  localparam int unsigned ROUNDED_W = PROD_W - ROUND_SHIFT;
  localparam int unsigned HALF_W = NCO_W / 2;
  localparam int unsigned SINCOS_STAGE = 4;
  localparam int unsigned CMUL_STAGE = SINCOS_STAGE + SINCOS_LATENCY;
  localparam int unsigned ROUND_STAGE = CMUL_STAGE + CMUL_LATENCY;
  localparam int unsigned OUT_STAGE = ROUND_STAGE + 2;
  localparam int unsigned TAG_DELAY = OUT_STAGE - SINCOS_STAGE;
  localparam int unsigned DATA_DELAY = CMUL_STAGE - SINCOS_STAGE;
  localparam logic signed [PROD_W-1:0] ROUND_HALF = PROD_W'(1) <<< (ROUND_SHIFT - 1);
  localparam logic signed [DEROT_W-1:0] DEROT_MAX = 2 ** (DEROT_W - 1) - 1;
  localparam logic signed [DEROT_W-1:0] DEROT_MIN = -(2 ** (DEROT_W - 1));

  // Step stage
  logic s2_valid_q;
  logic [PIDX_W-1:0] s2_pidx_q;
  ck_sample_pair_t s2_data_q[NUM_ANT];

  // Low phase stage
  logic [HALF_W-1:0] phase_lo_q;
  logic [HALF_W-1:0] base_lo;
  logic [HALF_W:0] sum_a_lo;
  logic [HALF_W:0] sum_b_lo;
  logic lo_valid_q;
  logic lo_first_q;
  logic [1:0][HALF_W-1:0] lo_phase_q;
  logic [1:0] lo_carry_q;
  logic [1:0][HALF_W-1:0] lo_step_hi_q;
  logic [1:0][NCO_W-1:0] lo_inc_q;
  logic [PIDX_W-1:0] lo_pidx_q;
  logic [1:0][VER_W-1:0] lo_ver_q;
  logic lo_hit_q;
  logic lo_odd_q;
  ck_sample_pair_t lo_data_q[NUM_ANT];

  // Full phase stage
  logic [HALF_W-1:0] phase_hi_q;
  logic [HALF_W-1:0] base_hi;
  logic [HALF_W-1:0] sum_hi[2];
  logic ph_valid_q;
  logic ph_first_q;
  logic [1:0][NCO_W-1:0] ph_phase_q;
  logic [1:0][NCO_W-1:0] ph_inc_q;
  logic [PIDX_W-1:0] ph_pidx_q;
  logic [1:0][VER_W-1:0] ph_ver_q;
  logic ph_hit_q;
  logic ph_odd_q;
  ck_sample_pair_t ph_data_q[NUM_ANT];

  // Rotation stages
  logic [TAG_DELAY-1:0] valid_pipe_q;
  logic [PIDX_W-1:0] pidx_pipe_q[TAG_DELAY];
  logic [1:0][VER_W-1:0] ver_pipe_q[TAG_DELAY];
  ck_sample_pair_t data_pipe_q[DATA_DELAY][NUM_ANT];
  logic signed [ANGLE_W-1:0] cos_value[2];
  logic signed [ANGLE_W-1:0] sin_value[2];
  logic signed [PROD_W-1:0] prod_re[NUM_ANT][2];
  logic signed [PROD_W-1:0] prod_im[NUM_ANT][2];
  logic signed [PROD_W-1:0] round_re_q[NUM_ANT][2];
  logic signed [PROD_W-1:0] round_im_q[NUM_ANT][2];

  // Saturate a rounded product to the output width
  function automatic logic signed [DEROT_W-1:0] saturate(input logic signed [PROD_W-1:0] value);
    logic signed [ROUNDED_W-1:0] shifted;
    shifted = ROUNDED_W'(value >>> ROUND_SHIFT);
    if (shifted > ROUNDED_W'(DEROT_MAX)) begin
      return DEROT_MAX;
    end
    if (shifted < ROUNDED_W'(DEROT_MIN)) begin
      return DEROT_MIN;
    end
    return DEROT_W'(shifted);
  endfunction

  // Register the pair beside its steps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_pidx_q <= in_pidx;
    s2_data_q <= in_data;
  end

  // Advance the low half of the phase accumulator
  // The accumulator is split into halves with a registered carry, so the upper half of
  // every phase follows one cycle after its lower half.
  assign base_lo = step_first ? '0 : phase_lo_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_lo_q <= '0;
      lo_valid_q <= 1'b0;
      lo_first_q <= 1'b0;
    end else begin
      lo_valid_q <= s2_valid_q;
      lo_first_q <= step_first;
      if (s2_valid_q) begin
        phase_lo_q <= sum_b_lo[HALF_W-1:0];
      end
    end
  end

  assign sum_a_lo = {1'b0, base_lo} + {1'b0, step_a[HALF_W-1:0]};
  assign sum_b_lo = {1'b0, base_lo} + {1'b0, step_b[HALF_W-1:0]};

  always_ff @(posedge clk) begin
    lo_phase_q[0] <= sum_a_lo[HALF_W-1:0];
    lo_phase_q[1] <= sum_b_lo[HALF_W-1:0];
    lo_carry_q[0] <= sum_a_lo[HALF_W];
    lo_carry_q[1] <= sum_b_lo[HALF_W];
    lo_step_hi_q[0] <= step_a[NCO_W-1:HALF_W];
    lo_step_hi_q[1] <= step_b[NCO_W-1:HALF_W];
    lo_inc_q[0] <= step_a;
    lo_inc_q[1] <= step_b - step_a;
    lo_pidx_q <= s2_pidx_q;
    lo_ver_q <= step_ver;
    lo_hit_q <= step_hit;
    lo_odd_q <= step_odd;
    lo_data_q <= s2_data_q;
  end

  // Advance the high half
  assign base_hi = lo_first_q ? '0 : phase_hi_q;

  for (genvar j = 0; j < 2; j++) begin : g_phase_hi
    assign sum_hi[j] = base_hi + lo_step_hi_q[j] + HALF_W'(lo_carry_q[j]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_hi_q <= '0;
      ph_valid_q <= 1'b0;
      ph_first_q <= 1'b0;
    end else begin
      ph_valid_q <= lo_valid_q;
      ph_first_q <= lo_first_q;
      if (lo_valid_q) begin
        phase_hi_q <= sum_hi[1];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < 2; j++) begin
      ph_phase_q[j] <= {sum_hi[j], lo_phase_q[j]};
    end
    ph_inc_q  <= lo_inc_q;
    ph_pidx_q <= lo_pidx_q;
    ph_ver_q  <= lo_ver_q;
    ph_hit_q  <= lo_hit_q;
    ph_odd_q  <= lo_odd_q;
    ph_data_q <= lo_data_q;
  end

  // Look up sine and cosine of both phases
  for (genvar j = 0; j < 2; j++) begin : g_sincos
    ck_sincos u_sincos (
        .clk     (clk),
        .in_phase(ph_phase_q[j][NCO_W-1-:ANGLE_W]),
        .out_cos (cos_value[j]),
        .out_sin (sin_value[j])
    );
  end

  // Delay the tag and the samples beside the lookup
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe_q <= '0;
    end else begin
      valid_pipe_q <= {valid_pipe_q[TAG_DELAY-2:0], ph_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    pidx_pipe_q[0] <= ph_pidx_q;
    ver_pipe_q[0]  <= ph_ver_q;
    data_pipe_q[0] <= ph_data_q;
    for (int unsigned i = 1; i < TAG_DELAY; i++) begin
      pidx_pipe_q[i] <= pidx_pipe_q[i-1];
      ver_pipe_q[i]  <= ver_pipe_q[i-1];
    end
    for (int unsigned i = 1; i < DATA_DELAY; i++) begin
      data_pipe_q[i] <= data_pipe_q[i-1];
    end
  end

  // Rotate every sample
  for (genvar a = 0; a < NUM_ANT; a++) begin : g_ant
    for (genvar j = 0; j < 2; j++) begin : g_sample
      ck_cmul #(
          .A_W(SAMPLE_W),
          .B_W(ANGLE_W)
      ) u_cmul (
          .clk   (clk),
          .conj_b(1'b0),
          .a_re  (data_pipe_q[DATA_DELAY-1][a][j].re),
          .a_im  (data_pipe_q[DATA_DELAY-1][a][j].im),
          .b_re  (cos_value[j]),
          .b_im  (sin_value[j]),
          .p_re  (prod_re[a][j]),
          .p_im  (prod_im[a][j])
      );

      // Round half up, then saturate
      always_ff @(posedge clk) begin
        round_re_q[a][j]  <= prod_re[a][j] + ROUND_HALF;
        round_im_q[a][j]  <= prod_im[a][j] + ROUND_HALF;
        rot_data[a][j].re <= saturate(round_re_q[a][j]);
        rot_data[a][j].im <= saturate(round_im_q[a][j]);
      end
    end
  end

  assign rot_valid = valid_pipe_q[TAG_DELAY-1];
  assign rot_pidx  = pidx_pipe_q[TAG_DELAY-1];
  assign rot_ver   = ver_pipe_q[TAG_DELAY-1];

  // Assertions
`ifndef SYNTHESIS
  logic [NCO_W-1:0] last_phase_q;
  logic [NCO_W-1:0] last_inc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_phase_q <= '0;
      last_inc_q   <= '0;
    end else if (ph_valid_q) begin
      last_phase_q <= ph_phase_q[1];
      last_inc_q   <= ph_inc_q[1];
    end
  end

  property p_phase_continuous;
    @(posedge clk) disable iff (!rst_n)
      ph_valid_q && !ph_first_q |-> ph_phase_q[0] == last_phase_q + ph_inc_q[0];
  endproperty
  assert property (p_phase_continuous)
  else $error("ck_derotate_rotate: phase of sample 0 is not the previous phase plus its increment");

  property p_phase_first;
    @(posedge clk) disable iff (!rst_n) ph_valid_q && ph_first_q |-> ph_phase_q[0] == ph_inc_q[0];
  endproperty
  assert property (p_phase_first)
  else $error("ck_derotate_rotate: first phase after acquisition is not the increment");

  property p_phase_within_pair;
    @(posedge clk) disable iff (!rst_n) ph_valid_q |-> ph_phase_q[1] == ph_phase_q[0] + ph_inc_q[1];
  endproperty
  assert property (p_phase_within_pair)
  else $error("ck_derotate_rotate: phase of sample 1 is not sample 0's plus its increment");

  property p_step_at_even_boundary;
    @(posedge clk) disable iff (!rst_n)
      ph_valid_q && !ph_first_q && ph_inc_q[0] != last_inc_q |-> ph_hit_q && !ph_odd_q;
  endproperty
  assert property (p_step_at_even_boundary)
  else $error("ck_derotate_rotate: increment changed away from a grid boundary");

  property p_step_at_odd_boundary;
    @(posedge clk) disable iff (!rst_n)
      ph_valid_q && ph_inc_q[1] != ph_inc_q[0] |-> ph_hit_q && ph_odd_q;
  endproperty
  assert property (p_step_at_odd_boundary)
  else $error("ck_derotate_rotate: increment changed inside a pair away from a grid boundary");
`endif

endmodule
