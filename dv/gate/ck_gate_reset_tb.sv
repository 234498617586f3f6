// Netlist reset from unknown state

module ck_gate_reset_tb;

  import ck_pkg::*;

  localparam ck_cfg_t CFG = CK_CFG_BUILD;
  localparam int unsigned NUM_ANT = CFG.num_ant;
  localparam int unsigned BEAT_W = 2 * $bits(ck_lane_t);
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned IDLE_CYCLES = 64;
  localparam int unsigned NUM_CONTROLS = 7;
  localparam logic [NUM_CONTROLS-1:0] ALL_CHECKED = '1;
  localparam logic [NUM_CONTROLS-1:0] FIRST_EDGE_CHECKED = 7'b1011111;
  localparam realtime HALF_PERIOD = 1.0;

  logic                               clk;
  logic                               rst_n;
  logic            [     NUM_ANT-1:0] ant_valid;
  ck_sample_pair_t [     NUM_ANT-1:0] ant_data;
  logic                               m_axis_tvalid;
  logic                               m_axis_tready;
  logic            [      BEAT_W-1:0] m_axis_tdata;
  logic                               m_axis_tlast;
  logic            [             2:0] m_axis_tuser;
  logic                               psel;
  logic                               penable;
  logic                               pwrite;
  logic            [  APB_ADDR_W-1:0] paddr;
  logic            [  APB_DATA_W-1:0] pwdata;
  logic            [APB_DATA_W/8-1:0] pstrb;
  logic            [             2:0] pprot;
  logic                               pready;
  logic            [  APB_DATA_W-1:0] prdata;
  logic                               pslverr;
  logic                               agc_freeze;
  logic                               agc_release;
  logic                               irq;

  logic            [NUM_CONTROLS-1:0] controls;
  string                              names         [NUM_CONTROLS];
  int unsigned                        unknown_count;
  int unsigned                        active_count;

  ck_ofdm_rx u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ant_valid    (ant_valid),
      .ant_data     (ant_data),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .agc_freeze   (agc_freeze),
      .agc_release  (agc_release),
      .irq          (irq)
  );

  // Group the control outputs
  assign controls = {m_axis_tvalid, m_axis_tlast, pready, pslverr, irq, agc_freeze, agc_release};
  initial
    names = '{
        "m_axis_tvalid",
        "m_axis_tlast",
        "pready",
        "pslverr",
        "irq",
        "agc_freeze",
        "agc_release"
    };

  // Generate the clock
  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  // Hold the inputs idle
  // The netlist's registers keep the simulator's unknown start, and only the
  // inputs are driven, so every known output comes from the reset.
  initial begin
    ant_valid = '0;
    ant_data = '0;
    m_axis_tready = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // Check every control output at one sample point
  task automatic check_controls(input string phase, input int unsigned cycle,
                                input logic [NUM_CONTROLS-1:0] checked);
    for (int i = 0; i < NUM_CONTROLS; i++) begin
      if (!checked[NUM_CONTROLS-1-i]) begin
        continue;
      end else if ($isunknown(controls[NUM_CONTROLS-1-i])) begin
        unknown_count++;
        $error("gate reset: %s is unknown %s, cycle %0d", names[i], phase, cycle);
      end else if (controls[NUM_CONTROLS-1-i]) begin
        active_count++;
        $error("gate reset: %s is high %s, cycle %0d", names[i], phase, cycle);
      end
    end
  endtask

  // Reset, release and stay idle
  initial begin
    unknown_count = 0;
    active_count = 0;
    rst_n = 1'b0;

    // Check before the first clock edge
    // Control registers reset asynchronously, so an output that is still
    // unknown here lacks its reset, even where the clock would later load it
    // with a known value. m_axis_tlast is left out, because it comes from the
    // output beat register, which has no reset and loads the reset value of
    // its source at the first clock edge in reset.
    #(HALF_PERIOD / 2);
    check_controls("before the first clock edge", 0, FIRST_EDGE_CHECKED);
    $display("gate reset: reset held for %0d cycles", RESET_CYCLES);
    for (int unsigned cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      check_controls("in reset", cycle, ALL_CHECKED);
    end

    // Release the reset away from the clock edge
    rst_n = 1'b1;
    $display("gate reset: reset released, checking %0d idle cycles", IDLE_CYCLES);
    for (int unsigned cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check_controls("after reset", cycle, ALL_CHECKED);
    end

    $display("gate reset: %0d unknown and %0d active control samples", unknown_count, active_count);
    if (unknown_count != 0 || active_count != 0) begin
      $fatal(1, "gate reset: control outputs not known and idle");
    end
    $display("gate reset: every control output known and idle");
    $finish;
  end

endmodule
