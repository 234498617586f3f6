// Register file

module ck_regs
  import ck_pkg::*;
  import ck_regs_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_BUILD,
    parameter type apb_req_t = ck_apb_req_t,
    parameter type apb_rsp_t = ck_apb_rsp_t
) (
    input  logic            clk,
    input  logic            rst_n,
    input  apb_req_t        apb_req,
    output apb_rsp_t        apb_rsp,
    input  ck_status_t      status,
    input  logic            draining,
    output logic            enable,
    output ck_ctx_t         ctx_next,
    output ck_det_par_t     det_par,
    output ck_short_coef_t  short_coef,
    output ck_long_coef_t   long_coef,
    output ck_long_qpsk_t   long_qpsk,
    output ck_pilot_table_t pilot_table,
    output ck_pilot_mask_t  pilot_mask,
    output logic            irq
);

  // APB phases
  logic out_of_reset_q;
  logic access;
  logic write_access;
  logic read_access;
  logic [APB_ADDR_W-1:0] address_q;
  ck_reg_write_t register_write;

  // Decode and read back
  logic settings_mapped;
  logic tables_mapped;
  logic report_mapped;
  logic mapped;
  logic read_only;
  logic table_refused;
  logic write_error;
  logic [APB_DATA_W-1:0] settings_read_data;
  logic [APB_DATA_W-1:0] tables_read_data;
  logic [APB_DATA_W-1:0] report_read_data;
  logic [APB_DATA_W-1:0] read_data;

  // Cross-links between the groups
  logic enable_q;
  logic tables_locked;
  logic pilots_ok;
  logic cfg_error;

  // Follow the APB phases
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign access = apb_req.psel && apb_req.penable && out_of_reset_q;
  assign write_access = access && apb_req.pwrite;
  assign read_access = access && !apb_req.pwrite;

  // Decode the address held since the setup phase
  // APB4 keeps paddr stable from the setup phase through the access phase, so
  // the decode starts from a register rather than from the port.
  always_ff @(posedge clk) begin
    address_q <= apb_req.paddr;
  end

  // Combine the groups' decodes
  assign mapped = (settings_mapped || tables_mapped || report_mapped) && address_q[1:0] == 2'b00;
  assign write_error = !mapped || read_only || table_refused;

  // Pass on a write that the map accepts
  always_comb begin
    register_write = '0;
    register_write.valid = write_access && !write_error;
    register_write.data = apb_req.pwdata;
    register_write.strobe = apb_req.pstrb;
  end

  // Control, staged settings and commit check
  ck_regs_settings #(
      .CFG(CFG)
  ) u_settings (
      .clk           (clk),
      .rst_n         (rst_n),
      .address       (address_q),
      .register_write(register_write),
      .pilots_ok     (pilots_ok),
      .mapped        (settings_mapped),
      .read_data     (settings_read_data),
      .enable        (enable_q),
      .cfg_error     (cfg_error),
      .ctx_next      (ctx_next),
      .det_par       (det_par)
  );

  // Sequence and pilot tables
  // The units below the framer read the tables while they finish the windows
  // issued before a disable, so the tables stay locked through the drain.
  assign tables_locked = enable_q || draining;

  ck_regs_tables u_tables (
      .clk           (clk),
      .rst_n         (rst_n),
      .address       (address_q),
      .register_write(register_write),
      .locked        (tables_locked),
      .mapped        (tables_mapped),
      .refused       (table_refused),
      .read_data     (tables_read_data),
      .short_coef    (short_coef),
      .long_coef     (long_coef),
      .long_qpsk     (long_qpsk),
      .pilot_table   (pilot_table),
      .pilot_mask    (pilot_mask),
      .pilots_ok     (pilots_ok)
  );

  // Status, interrupt, counters and results
  ck_regs_report #(
      .CFG(CFG)
  ) u_report (
      .clk           (clk),
      .rst_n         (rst_n),
      .address       (address_q),
      .register_write(register_write),
      .status        (status),
      .enable        (enable_q),
      .cfg_error     (cfg_error),
      .mapped        (report_mapped),
      .read_only     (read_only),
      .read_data     (report_read_data),
      .irq           (irq)
  );

  // Drive the response
  assign read_data = settings_read_data | tables_read_data | report_read_data;

  always_comb begin
    apb_rsp = '0;
    apb_rsp.pready = access;
    apb_rsp.pslverr = access && (apb_req.pwrite ? write_error : !mapped);
    apb_rsp.prdata = (read_access && mapped) ? read_data : '0;
  end

  assign enable = enable_q;

  // Assertions
  apb_response_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_rsp.pready |-> apb_req.psel && apb_req.penable);
  address_held_from_setup :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> apb_req.paddr == address_q);
  one_group_per_address :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> $onehot0(
      {settings_mapped, tables_mapped, report_mapped}
  ));
  write_passed_only_when_mapped :
  assert property (@(posedge clk) disable iff (!rst_n)
    register_write.valid |-> mapped && !read_only && !table_refused);

endmodule
