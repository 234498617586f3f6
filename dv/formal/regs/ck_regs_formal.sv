// Register file proof harness

module ck_regs_formal
  import ck_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input ck_apb_req_t apb_req,
    input ck_status_t  status,
    input logic [11:0] probe
);

  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMMIT = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_PKT = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_TIMING0 = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_TIMING1 = 12'h02C;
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

  // Follow the APB phases of the requester
  logic setup_q;
  logic waiting_q;
  ck_apb_req_t request_q;
  logic setup;
  logic access;

  assign setup = apb_req.psel && !apb_req.penable;
  assign access = apb_req.psel && apb_req.penable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_q <= 1'b0;
      waiting_q <= 1'b0;
      request_q <= '0;
    end else begin
      setup_q <= setup;
      waiting_q <= access && !apb_rsp.pready;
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

  // Merge write strobes
  function automatic logic [APB_DATA_W-1:0] merge(input logic [APB_DATA_W-1:0] old_value,
                                                  input logic [APB_DATA_W-1:0] new_value,
                                                  input logic [APB_DATA_W/8-1:0] strobe);
    for (int lane = 0; lane < APB_DATA_W / 8; lane++) begin
      if (strobe[lane]) begin
        old_value[lane*8+:8] = new_value[lane*8+:8];
      end
    end
    return old_value;
  endfunction

  // Shadow the staged fields that the commit check reads
  logic write;
  logic [APB_DATA_W-1:0] pkt_shadow;
  logic [APB_DATA_W-1:0] timing0_shadow;
  logic [APB_DATA_W-1:0] timing1_shadow;

  assign write = access && apb_req.pwrite && apb_rsp.pready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_shadow <= {6'd0, 10'd8, 8'd0, 4'(BUILT_ANTENNAS), 4'd0};
      timing0_shadow <= {8'd64, 1'b0, 7'd16, 8'd8, 1'b0, 7'd56};
      timing1_shadow <= {6'd0, 10'd480, 4'd0, 12'hFE0};
    end else if (write) begin
      if (apb_req.paddr == ADDR_PKT) begin
        pkt_shadow <= merge(pkt_shadow, apb_req.pwdata, apb_req.pstrb)
            & 32'h03FF_00F1;
      end
      if (apb_req.paddr == ADDR_TIMING0) begin
        timing0_shadow <= merge(timing0_shadow, apb_req.pwdata, apb_req.pstrb)
            & 32'hFF7F_FF7F;
      end
      if (apb_req.paddr == ADDR_TIMING1) begin
        timing1_shadow <= merge(timing1_shadow, apb_req.pwdata, apb_req.pstrb)
            & 32'h03FF_0FFF;
      end
    end
  end

  // Check the shadow set by the commit rules
  logic cp_long;
  logic [3:0] ant_mask;
  logic [9:0] num_data;
  logic [6:0] nc;
  logic [7:0] backoff;
  logic [6:0] tol;
  logic signed [11:0] search_offset;
  logic [9:0] search_len;
  int period;
  int prefix;
  logic staged_valid;

  assign cp_long = pkt_shadow[0];
  assign ant_mask = pkt_shadow[7:4];
  assign num_data = pkt_shadow[25:16];
  assign nc = timing0_shadow[6:0];
  assign backoff = timing0_shadow[15:8];
  assign tol = timing0_shadow[22:16];
  assign search_offset = timing1_shadow[11:0];
  assign search_len = timing1_shadow[25:16];
  assign period = cp_long ? 640 : 576;
  assign prefix = cp_long ? 128 : 64;

  assign staged_valid = num_data != 0 && ant_mask != 0 && (ant_mask & ~BUILT_ANTENNAS) == 0
      && nc >= 1 && nc <= 64 && tol <= 64 && int'(nc) + int'(backoff) <= prefix + 1
      && search_len >= 1 && int'(search_len) <= period - int'(nc) - 2 * int'(tol)
      && int'(search_len) + int'(backoff) + int'(tol) <= period
      && search_offset >= -256 && search_offset <= 255;

  // Classify commits
  logic commit;
  logic commit_refused_q;
  logic commit_accepted_q;
  ck_ctx_t ctx_q;

  assign commit = write && apb_req.paddr == ADDR_COMMIT && apb_req.pstrb[0] && apb_req.pwdata[0];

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

  // Check a pilot table as the enable rule reads it
  function automatic logic pilots_valid(input ck_pilot_table_t table_value);
    logic valid;
    valid = 1'b1;
    for (int entry = 0; entry < NUM_PILOTS; entry++) begin
      logic [BIN_IDX_W-1:0] bin;
      bin = table_value[entry].bin;
      if (bin == 0 || (bin > USED_HALF && bin < FFT_N - USED_HALF)) begin
        valid = 1'b0;
      end
      for (int other = 0; other < entry; other++) begin
        if (table_value[other].bin == bin) begin
          valid = 1'b0;
        end
      end
    end
    return valid;
  endfunction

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
  logic in_reset_q;

  assign tables = {pilot_table, long_qpsk, long_coef, short_coef};

  always_ff @(posedge clk) begin
    probe_q <= probe;
    probe_bit_q <= tables[probe];
    enable_q <= enable;
    in_reset_q <= !rst_n || !started;
  end

  always_comb begin
    assume (32'(probe) < TABLE_BITS);
    if (started) begin
      assume (probe == probe_q);
    end
  end

  // Table properties
  always_comb begin
    if (started && rst_n && !in_reset_q) begin
      tables_frozen : assert (!enable_q || tables[probe] == probe_bit_q);
      enable_needs_pilots : assert (enable_q || !enable || pilots_valid(pilot_table));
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
