// Derotator

module ck_derotate
  import ck_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_BUILD,
    parameter type corr_t = ck_nco_corr_t
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     smp_valid,
    input  logic            [ PIDX_W-1:0]            smp_pidx,
    input  ck_sample_pair_t                          smp_data       [CFG.num_ant],
    input  logic                                     acq_valid,
    input  logic signed     [  NCO_W-1:0]            acq_incr,
    input  logic                                     plan_valid,
    input  logic            [ SIDX_W-1:0]            plan_start_sidx,
    input  logic                                     plan_pkt,
    input  ck_ctx_slots_t                            ctx_slots,
    input  logic            [        1:0]            corr_valid,
    input  corr_t                                    corr           [          2],
    input  logic            [SYM_CNT_W:0]            corr_win       [          2],
    input  logic                                     slip_valid,
    input  logic                                     slip_pkt,
    input  logic                                     slip_late,
    input  logic            [SYM_CNT_W:0]            slip_win,
    input  logic                                     seq_abort,
    output logic                                     rot_valid,
    output logic            [ PIDX_W-1:0]            rot_pidx,
    output ck_derot_pair_t                           rot_data       [CFG.num_ant],
    output logic            [        1:0][VER_W-1:0] rot_ver,
    output logic            [ PIDX_W-1:0]            acq_origin
);

  localparam int unsigned NUM_ANT = CFG.num_ant;

  // Input stage
  logic in_valid_q;
  logic [PIDX_W-1:0] in_pidx_q;
  ck_sample_pair_t in_data_q[NUM_ANT];

  // Steps of the registered pair
  logic step_first;
  logic step_hit;
  logic step_odd;
  logic [NCO_W-1:0] step_a;
  logic [NCO_W-1:0] step_b;
  logic [1:0][VER_W-1:0] step_ver;

  // Register the input pair
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= smp_valid;
    end
  end

  always_ff @(posedge clk) begin
    in_pidx_q <= smp_pidx;
    in_data_q <= smp_data;
  end

  // Follow corrections and the window grid
  ck_derotate_control #(
      .corr_t(corr_t)
  ) u_control (
      .clk            (clk),
      .rst_n          (rst_n),
      .smp_valid      (smp_valid),
      .in_valid       (in_valid_q),
      .in_pidx        (in_pidx_q),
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
      .step_first     (step_first),
      .step_hit       (step_hit),
      .step_odd       (step_odd),
      .step_a         (step_a),
      .step_b         (step_b),
      .step_ver       (step_ver),
      .acq_origin     (acq_origin)
  );

  // Accumulate the phase and rotate the samples
  ck_derotate_rotate #(
      .CFG(CFG)
  ) u_rotate (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid_q),
      .in_pidx   (in_pidx_q),
      .in_data   (in_data_q),
      .step_first(step_first),
      .step_hit  (step_hit),
      .step_odd  (step_odd),
      .step_a    (step_a),
      .step_b    (step_b),
      .step_ver  (step_ver),
      .rot_valid (rot_valid),
      .rot_pidx  (rot_pidx),
      .rot_data  (rot_data),
      .rot_ver   (rot_ver)
  );

  // Assertions
  assert property (@(posedge clk) disable iff (!rst_n) rot_valid |-> !$isunknown(rot_pidx))
  else $error("ck_derotate: unknown pair index on a valid output");

endmodule
