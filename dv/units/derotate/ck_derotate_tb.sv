// Derotator testbench

module ck_derotate_tb;
  import ck_pkg::*;

  localparam ck_cfg_t CFG = CK_CFG_BUILD;
  localparam int unsigned NUM_ANT = CFG.num_ant;
  localparam int unsigned PAIR_W = $bits(ck_sample_pair_t);
  localparam int unsigned DATA_AT = 195;
  localparam int unsigned IN_W = DATA_AT + NUM_ANT * PAIR_W;
  localparam int unsigned OUT_W = 4 + 2 * PIDX_W + NUM_ANT * PAIR_W + 2 * VER_W;

  logic clk;
  logic start;
  logic done;
  logic [IN_W-1:0] stimulus;
  logic [OUT_W-1:0] result;

  logic rst_n;
  logic smp_valid;
  logic [PIDX_W-1:0] smp_pidx;
  ck_sample_pair_t smp_data[NUM_ANT];
  logic acq_valid;
  logic signed [NCO_W-1:0] acq_incr;
  logic plan_valid;
  logic [SIDX_W-1:0] plan_start_sidx;
  logic plan_pkt;
  ck_ctx_slots_t ctx_slots;
  logic [1:0] corr_valid;
  ck_nco_corr_t corr[2];
  logic [SYM_CNT_W:0] corr_win[2];
  logic slip_valid;
  logic slip_pkt;
  logic slip_late;
  logic [SYM_CNT_W:0] slip_win;
  logic seq_abort;
  logic rot_valid;
  logic [PIDX_W-1:0] rot_pidx;
  ck_derot_pair_t rot_data[NUM_ANT];
  logic [1:0][VER_W-1:0] rot_ver;
  logic [PIDX_W-1:0] acq_origin;
  logic [NUM_ANT*PAIR_W-1:0] rot_flat;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Unpack the stimulus word
  assign rst_n = stimulus[0];
  assign smp_valid = stimulus[1];
  assign smp_pidx = stimulus[2+:PIDX_W];
  assign acq_valid = stimulus[17];
  assign acq_incr = stimulus[18+:NCO_W];
  assign plan_valid = stimulus[50];
  assign plan_start_sidx = stimulus[51+:SIDX_W];
  assign plan_pkt = stimulus[67];
  assign corr_valid = stimulus[68+:2];
  assign corr[0].pkt = stimulus[70];
  assign corr[0].delta = stimulus[71+:NCO_W];
  assign corr[1].pkt = stimulus[103];
  assign corr[1].delta = stimulus[104+:NCO_W];
  assign corr_win[0] = stimulus[158+:SYM_CNT_W+1];
  assign corr_win[1] = stimulus[169+:SYM_CNT_W+1];
  assign slip_valid = stimulus[180];
  assign slip_pkt = stimulus[181];
  assign slip_late = stimulus[182];
  assign slip_win = stimulus[183+:SYM_CNT_W+1];
  assign seq_abort = stimulus[194];

  always_comb begin
    ctx_slots = '0;
    ctx_slots[0].cp_long = stimulus[136];
    ctx_slots[0].num_data = stimulus[137+:SYM_CNT_W];
    ctx_slots[1].cp_long = stimulus[147];
    ctx_slots[1].num_data = stimulus[148+:SYM_CNT_W];
  end

  for (genvar a = 0; a < NUM_ANT; a++) begin : g_ant
    assign smp_data[a] = stimulus[DATA_AT+a*PAIR_W+:PAIR_W];
    assign rot_flat[a*PAIR_W+:PAIR_W] = rot_data[a];
  end

  assign result = {acq_origin, rot_ver, rot_flat, rot_pidx, 3'b000, rot_valid};

  ck_derotate #(
      .CFG(CFG)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .smp_valid      (smp_valid),
      .smp_pidx       (smp_pidx),
      .smp_data       (smp_data),
      .acq_valid      (acq_valid),
      .acq_incr       (acq_incr),
      .plan_valid     (plan_valid),
      .plan_start_sidx(plan_start_sidx),
      .plan_pkt       (plan_pkt),
      .ctx_slots      (ctx_slots),
      .corr_valid     (corr_valid),
      .corr           (corr),
      .corr_win       (corr_win),
      .slip_valid     (slip_valid),
      .slip_pkt       (slip_pkt),
      .slip_late      (slip_late),
      .slip_win       (slip_win),
      .seq_abort      (seq_abort),
      .rot_valid      (rot_valid),
      .rot_pidx       (rot_pidx),
      .rot_data       (rot_data),
      .rot_ver        (rot_ver),
      .acq_origin     (acq_origin)
  );

  ck_unit_port #(
      .IN_W (IN_W),
      .OUT_W(OUT_W),
      .NAME ("derotate")
  ) u_port (
      .clk     (clk),
      .start   (start),
      .stimulus(stimulus),
      .result  (result),
      .done    (done)
  );

endmodule
