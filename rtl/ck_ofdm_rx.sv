// OFDM receive engine top level

module ck_ofdm_rx
  import ck_pkg::*;
#(
  parameter ck_cfg_t CFG = CK_CFG_BUILD,
  parameter type apb_req_t = ck_apb_req_t,
  parameter type apb_rsp_t = ck_apb_rsp_t
) (
  input  logic                                  clk,
  input  logic                                  rst_n,
  input  logic            [CFG.num_ant-1:0]     ant_valid,
  input  ck_sample_pair_t [CFG.num_ant-1:0]     ant_data,
  output logic                                  m_axis_tvalid,
  input  logic                                  m_axis_tready,
  output logic            [2*$bits(ck_lane_t)-1:0] m_axis_tdata,
  output logic                                  m_axis_tlast,
  output logic            [2:0]                 m_axis_tuser,
  input  logic                                  psel,
  input  logic                                  penable,
  input  logic                                  pwrite,
  input  logic            [APB_ADDR_W-1:0]      paddr,
  input  logic            [APB_DATA_W-1:0]      pwdata,
  input  logic            [APB_DATA_W/8-1:0]    pstrb,
  input  logic            [2:0]                 pprot,
  output logic                                  pready,
  output logic            [APB_DATA_W-1:0]      prdata,
  output logic                                  pslverr,
  output logic                                  agc_freeze,
  output logic                                  agc_release,
  output logic                                  irq
);

  // Register interface
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  ck_status_t status;
  logic enable;
  ck_ctx_t ctx_next;
  ck_det_par_t det_par;
  ck_short_coef_t short_coef;
  ck_long_coef_t long_coef;
  ck_long_qpsk_t long_qpsk;
  ck_pilot_table_t pilot_table;
  ck_pilot_mask_t pilot_mask;

  // Gather the APB request
  always_comb begin
    apb_req = '0;
    apb_req.psel = psel;
    apb_req.penable = penable;
    apb_req.pwrite = pwrite;
    apb_req.paddr = paddr;
    apb_req.pwdata = pwdata;
    apb_req.pstrb = pstrb;
    apb_req.pprot = pprot;
  end

  assign pready = apb_rsp.pready;
  assign prdata = apb_rsp.prdata;
  assign pslverr = apb_rsp.pslverr;

  ck_regs #(
    .CFG      (CFG),
    .apb_req_t(apb_req_t),
    .apb_rsp_t(apb_rsp_t)
  ) u_regs (
    .clk        (clk),
    .rst_n      (rst_n),
    .apb_req    (apb_req),
    .apb_rsp    (apb_rsp),
    .status     (status),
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

  // Units not yet integrated leave the datapath idle
  assign status = '0;
  assign m_axis_tvalid = 1'b0;
  assign m_axis_tdata = '0;
  assign m_axis_tlast = 1'b0;
  assign m_axis_tuser = '0;
  assign agc_freeze = 1'b0;
  assign agc_release = 1'b0;

endmodule
