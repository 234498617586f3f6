// Register file test harness

module ck_regs_tb
  import ck_pkg::*;
#(
  parameter int unsigned NUM_ANT = 1
) (
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic                      psel,
  input  logic                      penable,
  input  logic                      pwrite,
  input  logic [APB_ADDR_W-1:0]     paddr,
  input  logic [APB_DATA_W-1:0]     pwdata,
  input  logic [APB_DATA_W/8-1:0]   pstrb,
  output logic                      pready,
  output logic [APB_DATA_W-1:0]     prdata,
  output logic                      pslverr,
  input  logic [9:0]                events,
  input  logic [MAX_ANT-1:0]        saturated,
  input  logic                      result_valid,
  input  logic [15:0]               result_value,
  input  logic                      draining,
  output logic                      enable,
  output logic                      irq,
  output logic                      cp_long,
  output logic [SYM_CNT_W-1:0]      num_data,
  output logic [MAX_ANT-1:0]        ant_mask,
  output logic [6:0]                nc,
  output logic [7:0]                backoff,
  output logic [9:0]                search_len,
  output logic [FFT_N-1:0]          pilot_mask,
  output logic [7:0]                plateau_frac,
  output logic [3:0]                short_code0,
  output logic [3:0]                long_code511,
  output logic [1:0]                qpsk_code511,
  output ck_chest_par_t             chest_par
);

  localparam ck_cfg_t CFG = '{num_ant: NUM_ANT};

  ck_apb_req_t apb_req;
  ck_apb_rsp_t apb_rsp;
  ck_status_t status;
  ck_ctx_t ctx_next;
  ck_det_par_t det_par;
  ck_short_coef_t short_coef;
  ck_long_coef_t long_coef;
  ck_long_qpsk_t long_qpsk;
  ck_pilot_table_t pilot_table;

  // Drive the request and status
  always_comb begin
    apb_req = '0;
    apb_req.psel = psel;
    apb_req.penable = penable;
    apb_req.pwrite = pwrite;
    apb_req.paddr = paddr;
    apb_req.pwdata = pwdata;
    apb_req.pstrb = pstrb;
    status = '0;
    status.detect = events[0];
    status.false_trig = events[1];
    status.sync_fail = events[2];
    status.pkt_done = events[3];
    status.drop = events[4];
    status.fft_ovf = events[5];
    status.valid_mismatch = events[6];
    status.early_end_lost = events[7];
    status.align_overrun = events[9];
    status.saturated = saturated;
    status.coarse_valid = result_valid;
    status.coarse_angle = result_value;
    status.decision_valid = events[8];
    status.theta1 = result_value;
    status.theta2 = result_value + 16'd1;
    status.estimate = result_value + 16'd2;
    status.fail_code = result_value[1:0];
    status.smooth_valid = result_valid;
    status.smooth_set = result_value[4+:SMOOTH_SET_W];
  end

  assign pready = apb_rsp.pready;
  assign prdata = apb_rsp.prdata;
  assign pslverr = apb_rsp.pslverr;
  assign cp_long = ctx_next.cp_long;
  assign num_data = ctx_next.num_data;
  assign ant_mask = ctx_next.ant_mask;
  assign nc = ctx_next.timing.nc;
  assign backoff = ctx_next.timing.backoff;
  assign search_len = ctx_next.timing.search_len;
  assign chest_par = ctx_next.chest;
  assign plateau_frac = det_par.plateau_frac;
  assign short_code0 = short_coef[0];
  assign long_code511 = long_coef[FFT_N-1];
  assign qpsk_code511 = long_qpsk[FFT_N-1];

  ck_regs #(
    .CFG(CFG)
  ) u_regs (
    .clk        (clk),
    .rst_n      (rst_n),
    .apb_req    (apb_req),
    .apb_rsp    (apb_rsp),
    .status     (status),
    .draining   (draining),
    .enable     (enable),
    .ctx_next   (ctx_next),
    .det_par    (det_par),
    .short_coef (short_coef),
    .long_coef  (long_coef),
    .long_qpsk  (long_qpsk),
    .pilot_table(pilot_table),
    .pilot_mask (pilot_mask),
    .irq        (irq)
  );

endmodule
