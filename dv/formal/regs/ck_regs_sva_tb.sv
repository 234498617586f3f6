// Register file checker testbench

module ck_regs_sva_tb;
  import ck_pkg::*;

  localparam int unsigned NUM_ACCESSES = 6000;
  localparam int unsigned DRAIN_MAX = 64;

  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMMIT = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_PKT = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_TIMING0 = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_TIMING1 = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_SHORT_BASE = 12'h400;
  localparam logic [APB_ADDR_W-1:0] ADDR_LONG_BASE = 12'h500;
  localparam logic [APB_ADDR_W-1:0] ADDR_QPSK_BASE = 12'h600;
  localparam logic [APB_ADDR_W-1:0] ADDR_PILOT_BASE = 12'h700;

  logic clk;
  logic rst_n;
  ck_apb_req_t apb_req;
  ck_apb_rsp_t apb_rsp;
  ck_status_t status;
  logic draining;
  logic enable;
  ck_ctx_t ctx_next;
  ck_det_par_t det_par;
  ck_short_coef_t short_coef;
  ck_long_coef_t long_coef;
  ck_long_qpsk_t long_qpsk;
  ck_pilot_table_t pilot_table;
  ck_pilot_mask_t pilot_mask;
  logic irq;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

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

  ck_regs_sva u_sva (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_req    (apb_req),
      .apb_rsp    (apb_rsp),
      .draining   (draining),
      .enable     (enable),
      .ctx_next   (ctx_next),
      .short_coef (short_coef),
      .long_coef  (long_coef),
      .long_qpsk  (long_qpsk),
      .pilot_table(pilot_table),
      .pilot_mask (pilot_mask)
  );

  // Drive random events into the status port
  always @(posedge clk) begin
    status <= ck_status_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
  end

  // Drain after every write that clears a set ENABLE
  // Each drain lasts 1 to DRAIN_MAX cycles instead of the receiver's 1,024, so
  // that table writes also land between drains. The unit sees only the level.
  int unsigned drain_left;
  logic disable_write;

  assign disable_write = enable && apb_req.psel && apb_req.penable && apb_req.pwrite
      && apb_req.paddr == ADDR_CTRL && apb_req.pstrb[0] && !apb_req.pwdata[0];
  assign draining = drain_left != 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_left <= 0;
    end else if (disable_write) begin
      drain_left <= $urandom_range(DRAIN_MAX, 1);
    end else if (drain_left != 0) begin
      drain_left <= drain_left - 1;
    end
  end

  // Count the setup phases sent and the ones the unit saw
  int unsigned setups_sent = 0;
  int unsigned setups_seen = 0;

  always @(posedge clk) begin
    if (apb_req.psel && !apb_req.penable) begin
      setups_seen <= setups_seen + 1;
    end
  end

  // Leave the bus idle for some cycles
  // Drive the request once in a time step. Verilator does not keep the order of two
  // nonblocking assignments to one variable when a timing control lies between them.
  task automatic idle(input int cycles);
    apb_req <= '0;
    repeat (cycles) @(posedge clk);
  endtask

  // Run one APB access with a setup and an access phase
  // The access phase stays on the bus until the next setup phase or idle replaces it.
  task automatic access(input logic write, input logic [APB_ADDR_W-1:0] address,
                        input logic [APB_DATA_W-1:0] data, input logic [3:0] strobe);
    apb_req <= '{
        psel: 1'b1,
        penable: 1'b0,
        pwrite: write,
        paddr: address,
        pwdata: data,
        pstrb: write ? strobe : 4'd0,
        pprot: 3'($urandom())
    };
    setups_sent++;
    @(posedge clk);
    apb_req.penable <= 1'b1;
    @(posedge clk);

    // Allow no wait states, which the register file never inserts
    if (!apb_rsp.pready) begin
      $fatal(1, "regs_sva: no pready in the access phase of %0s %03h", write ? "write" : "read",
             address);
    end
    if ($urandom_range(1)) begin
      idle(1);
    end
  endtask

  // Pick a value inside the commit rules half of the time, else near their limits
  function automatic logic [APB_DATA_W-1:0] pkt_value();
    if ($urandom_range(1)) begin
      return {6'd0, 10'($urandom_range(9, 1)), 8'd0, 4'd1, 3'd0, 1'($urandom())};
    end
    return {6'd0, 10'($urandom_range(2)), 8'd0, 4'($urandom_range(3)), 3'd0, 1'($urandom())};
  endfunction

  function automatic logic [APB_DATA_W-1:0] timing0_value();
    logic [6:0] nc;
    if ($urandom_range(1)) begin
      nc = 7'($urandom_range(32, 1));
      return {8'($urandom()), 1'b0, 7'($urandom_range(16)), 8'($urandom_range(33 - nc)), 1'b0, nc};
    end
    return {8'($urandom()), 1'b0, 7'($urandom_range(70)), 8'($urandom_range(140)), 1'b0,
            7'($urandom_range(66))};
  endfunction

  function automatic logic [APB_DATA_W-1:0] timing1_value();
    if ($urandom_range(1)) begin
      return {6'd0, 10'($urandom_range(400, 1)), 4'd0, 12'($urandom_range(511) - 256)};
    end
    return {6'd0, 10'($urandom_range(600)), 4'd0, 12'($urandom_range(520) - 260)};
  endfunction

  // Load a valid pilot table, every bin on the used band and distinct
  task automatic load_pilots();
    for (int pilot = 0; pilot < NUM_PILOTS; pilot++) begin
      access(1'b1, ADDR_PILOT_BASE + APB_ADDR_W'(4 * pilot),
             {14'd0, 2'($urandom()), 7'd0, 9'(pilot < 8 ? 1 + 20 * pilot : 320 + 20 * pilot)},
             4'hF);
    end
  endtask

  initial begin
    logic [APB_ADDR_W-1:0] address;
    rst_n = 1'b0;
    apb_req = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    load_pilots();

    // Mix settings, commits, table writes and enable changes
    for (int count = 0; count < NUM_ACCESSES; count++) begin
      case ($urandom_range(9))
        0: access(1'b1, ADDR_PKT, pkt_value(), $urandom_range(1) ? 4'hF : 4'($urandom()));
        1: access(1'b1, ADDR_TIMING0, timing0_value(), $urandom_range(1) ? 4'hF : 4'($urandom()));
        2: access(1'b1, ADDR_TIMING1, timing1_value(), $urandom_range(1) ? 4'hF : 4'($urandom()));
        3: access(1'b1, ADDR_COMMIT, 32'($urandom_range(1)), 4'($urandom()));
        4: access(1'b1, ADDR_CTRL, 32'($urandom_range(3) != 0), 4'hF);
        5: begin
          address = ADDR_PILOT_BASE + APB_ADDR_W'(4 * $urandom_range(NUM_PILOTS - 1));
          access(1'b1, address, {14'd0, 2'($urandom()), 7'd0, 9'($urandom())}, 4'($urandom()));
        end
        6: begin
          address = ADDR_LONG_BASE + APB_ADDR_W'(4 * $urandom_range(63));
          access(1'b1, address, $urandom(), 4'($urandom()));
        end
        7: begin
          address = $urandom_range(1) ? ADDR_SHORT_BASE + APB_ADDR_W'(4 * $urandom_range(7))
              : ADDR_QPSK_BASE + APB_ADDR_W'(4 * $urandom_range(31));
          access(1'b1, address, $urandom(), 4'($urandom()));
        end
        8: access(1'b0, 12'($urandom()) & 12'hFFC, '0, 4'd0);
        default: begin
          if (!enable) begin
            load_pilots();
          end
        end
      endcase

      // Reset once in mid-traffic
      if (count == NUM_ACCESSES / 2) begin
        idle(0);
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        @(posedge clk);
      end
      if (count % 1000 == 999) begin
        $display("regs_sva: %0d accesses, %0d commits refused, %0d accepted, %0d writes while enabled",
                 count + 1, u_sva.commits_refused, u_sva.commits_accepted, u_sva.enabled_writes);
        $display("regs_sva: %0d table writes while draining, %0d while idle", u_sva.drain_writes,
                 u_sva.table_writes);
      end
    end

    idle(1);

    // Fail when a setup phase the testbench sent never reached the unit
    if (setups_seen != setups_sent) begin
      $error("regs_sva: %0d setup phases sent, %0d reached the unit", setups_sent, setups_seen);
    end
    if (u_sva.commits_refused < 20 || u_sva.commits_accepted < 20 || u_sva.enabled_writes < 100) begin
      $error("regs_sva: properties not exercised (%0d refused, %0d accepted, %0d enabled writes)",
             u_sva.commits_refused, u_sva.commits_accepted, u_sva.enabled_writes);
    end
    if (u_sva.drain_writes < 50 || u_sva.table_writes < 100) begin
      $error("regs_sva: table lock not exercised (%0d writes while draining, %0d while idle)",
             u_sva.drain_writes, u_sva.table_writes);
    end
    $display("regs_sva: done");
    $finish;
  end

endmodule
