// Register file proof harness

module ck_regs_formal
  import ck_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input ck_apb_req_t apb_req,
    input ck_status_t  status,
    input logic        draining,
    input logic [11:0] probe
);

  localparam logic [MAX_ANT-1:0] BUILT_ANTENNAS = MAX_ANT'((1 << CK_CFG_BUILD.num_ant) - 1);

  ck_apb_rsp_t apb_rsp;
  logic enable;
  ck_ctx_t ctx_next;
  ck_det_par_t det_par;
  ck_short_coef_t short_coef;
  ck_long_coef_t long_coef;
  ck_long_qpsk_t long_qpsk;
  ck_pilot_table_t pilot_table;
  ck_pilot_mask_t pilot_mask;
  logic irq;

  ck_regs u_dut (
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

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Follow the requester as the checker does
  `include "ck_regs_shadow.svh"

  // Hold the previous request
  ck_apb_req_t request_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= '0;
    end else begin
      request_q <= apb_req;
    end
  end

  // Keep the requester to the APB4 protocol
  always_comb begin
    if (!rst_n || !started) begin
      assume (!apb_req.psel);
    end else begin
      assume (!access || setup_q || waiting_q);
      assume (!(setup_q || waiting_q) || access);
      assume (!access || (apb_req.paddr == request_q.paddr && apb_req.pwrite == request_q.pwrite
          && apb_req.pwdata == request_q.pwdata && apb_req.pstrb == request_q.pstrb
          && apb_req.pprot == request_q.pprot));
      assume (!apb_req.psel || apb_req.pwrite || apb_req.pstrb == '0);
    end
  end

  // Classify commits
  logic commit_refused_q;
  logic commit_accepted_q;
  ck_ctx_t ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_refused_q <= 1'b0;
      commit_accepted_q <= 1'b0;
    end else begin
      commit_refused_q <= commit && !staged_valid;
      commit_accepted_q <= commit && staged_valid;
    end
  end

  typedef struct packed {
    logic cp_long;
    logic [9:0] num_data;
    logic [3:0] ant_mask;
    logic [6:0] nc;
    logic [7:0] backoff;
    logic [6:0] tol;
    logic signed [11:0] search_offset;
    logic [9:0] search_len;
  } fields_t;

  fields_t fields_q;

  always_ff @(posedge clk) begin
    ctx_q <= ctx_next;
    fields_q <= '{cp_long, num_data, ant_mask, nc, backoff, tol, search_offset, search_len};
  end

  // Follow one symbolic bit of the tables
  // The probe stands for every table bit at once, so the proof holds one bit
  // of history instead of a copy of all the tables. The pilot mask is derived
  // from the pilot table a cycle later and is checked in simulation only.
  localparam int unsigned TABLE_BITS = $bits(ck_short_coef_t) + $bits(ck_long_coef_t)
      + $bits(ck_long_qpsk_t) + $bits(ck_pilot_table_t);

  logic [TABLE_BITS-1:0] tables;
  logic [11:0] probe_q;
  logic probe_bit_q;
  logic enable_q;
  logic locked_q;
  logic in_reset_q;

  assign tables = {pilot_table, long_qpsk, long_coef, short_coef};

  always_ff @(posedge clk) begin
    probe_q <= probe;
    probe_bit_q <= tables[probe];
    enable_q <= enable;
    locked_q <= enable || draining;
    in_reset_q <= !rst_n || !started;
  end

  always_comb begin
    assume (32'(probe) < TABLE_BITS);
    if (started) begin
      assume (probe == probe_q);
    end
  end

  // Table properties
  // The proof front end reads immediate assertions only, so the checker states these again in SVA.
  always_comb begin
    if (started && rst_n && !in_reset_q) begin
      tables_frozen : assert (!locked_q || tables[probe] == probe_bit_q);
      enable_needs_pilots : assert (enable_q || !enable || pilots_valid(pilot_table));
    end
    if (started && rst_n) begin
      table_write_refused : assert (!(table_write && (enable || draining))
          || (apb_rsp.pready && apb_rsp.pslverr));
      table_write_accepted : assert (!(table_write && !enable && !draining) || !apb_rsp.pslverr);
    end
  end

  // APB response properties
  always_comb begin
    if (started) begin
      no_ready_in_reset : assert (rst_n || !apb_rsp.pready);
    end
    if (started && rst_n) begin
      ready_in_access : assert (!apb_rsp.pready || (access && (setup_q || waiting_q)));
      access_completes : assert (!access || apb_rsp.pready);
    end
  end

  // Split the set into its smoothing taps and the other fields
  // The three tap sets hold most of the set's flops, and the solver proves the
  // two parts apart far sooner than the whole set in one property.
  ck_ctx_t ctx_next_fields;
  ck_ctx_t ctx_q_fields;

  always_comb begin
    ctx_next_fields = ctx_next;
    ctx_next_fields.chest.smooth_taps = '0;
    ctx_q_fields = ctx_q;
    ctx_q_fields.chest.smooth_taps = '0;
  end

  // Commit properties
  always_comb begin
    if (started && rst_n && !in_reset_q) begin
      refused_commit_keeps_set : assert (!commit_refused_q || ctx_next == ctx_q);
      set_changes_on_commit : assert (commit_accepted_q || ctx_next_fields == ctx_q_fields);
      taps_change_on_commit : assert (commit_accepted_q
          || ctx_next.chest.smooth_taps == ctx_q.chest.smooth_taps);
      committed_fields : assert (!commit_accepted_q || (ctx_next.cp_long == fields_q.cp_long
          && ctx_next.num_data == fields_q.num_data && ctx_next.ant_mask == fields_q.ant_mask
          && ctx_next.timing.nc == fields_q.nc && ctx_next.timing.backoff == fields_q.backoff
          && ctx_next.timing.tol == fields_q.tol
          && ctx_next.timing.search_offset == fields_q.search_offset
          && ctx_next.timing.search_len == fields_q.search_len));
    end
  end

endmodule
