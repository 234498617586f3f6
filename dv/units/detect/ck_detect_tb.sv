// Packet detector testbench

module ck_detect_tb;
  import ck_pkg::*;

  localparam ck_cfg_t CFG = CK_CFG_BUILD;
  localparam int unsigned NUM_ANT = CFG.num_ant;
  localparam int unsigned PAIR_W = $bits(ck_sample_pair_t);
  localparam int unsigned COEF_AT = 66;
  localparam int unsigned DATA_AT = COEF_AT + $bits(ck_short_coef_t);
  localparam int unsigned IN_W = DATA_AT + NUM_ANT * PAIR_W;
  localparam int unsigned OUT_W = 8 + ANGLE_W + NCO_W + 2 * SIDX_W + 8;

  logic clk;
  logic start;
  logic done;
  logic [IN_W-1:0] stimulus;
  logic [OUT_W-1:0] result;

  logic rst_n;
  logic smp_valid;
  logic [PIDX_W-1:0] smp_pidx;
  ck_sample_pair_t smp_data[NUM_ANT];
  logic arm;
  logic rearm;
  ck_det_par_t par;
  ck_short_coef_t short_coef;
  logic agc_freeze;
  logic [SIDX_W-1:0] trig_sidx;
  logic false_trig;
  logic acq_valid;
  logic signed [ANGLE_W-1:0] acq_angle;
  logic signed [NCO_W-1:0] acq_incr;
  logic fall_valid;
  logic [SIDX_W-1:0] fall_sidx;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Unpack the stimulus word
  assign rst_n = stimulus[0];
  assign smp_valid = stimulus[1];
  assign smp_pidx = stimulus[2+:PIDX_W];
  assign arm = stimulus[17];
  assign rearm = stimulus[18];
  assign par.plateau_frac = stimulus[19+:8];
  assign par.plateau_hold = stimulus[27+:8];
  assign par.acc_len = stimulus[35+:11];
  assign par.confirm_frac = stimulus[46+:8];
  assign par.fall_timeout = stimulus[54+:12];
  assign short_coef = stimulus[COEF_AT+:$bits(ck_short_coef_t)];

  for (genvar a = 0; a < NUM_ANT; a++) begin : g_ant
    assign smp_data[a] = stimulus[DATA_AT+a*PAIR_W+:PAIR_W];
  end

  assign result = {
    3'b000,
    u_dut.plat_valid,
    u_dut.conf,
    u_dut.plat,
    fall_sidx,
    trig_sidx,
    acq_incr,
    acq_angle,
    4'b0000,
    fall_valid,
    acq_valid,
    false_trig,
    agc_freeze
  };

  ck_detect #(
      .CFG(CFG)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .smp_valid (smp_valid),
      .smp_pidx  (smp_pidx),
      .smp_data  (smp_data),
      .arm       (arm),
      .rearm     (rearm),
      .rearm_pidx(smp_pidx),
      .par       (par),
      .short_coef(short_coef),
      .agc_freeze(agc_freeze),
      .trig_sidx (trig_sidx),
      .false_trig(false_trig),
      .acq_valid (acq_valid),
      .acq_angle (acq_angle),
      .acq_incr  (acq_incr),
      .fall_valid(fall_valid),
      .fall_sidx (fall_sidx)
  );

  ck_unit_port #(
      .IN_W (IN_W),
      .OUT_W(OUT_W),
      .NAME ("detect")
  ) u_port (
      .clk     (clk),
      .start   (start),
      .stimulus(stimulus),
      .result  (result),
      .done    (done)
  );

endmodule
