// Receiver top-level test harness

module ck_ofdm_rx_tb
  import ck_pkg::*;
(
    output logic                    clk,
    input  logic                    rst_n,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    input  logic [             2:0] pprot,
    output logic                    pready,
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pslverr,
    output logic                    agc_freeze,
    output logic                    agc_release,
    output logic                    irq,
    input  logic                    run_start,
    input  logic [            15:0] run_id,
    input  logic [            31:0] stim_length,
    input  logic [            31:0] ready_length,
    input  logic                    ready_default,
    input  logic                    ready_on_valid,
    output logic                    stim_done,
    output logic [            31:0] stim_cycles,
    output logic [            31:0] beat_count,
    output logic [            31:0] cycle,
    output logic [            31:0] sva_errors
);

  localparam ck_cfg_t CFG = CK_CFG_BUILD;
  localparam int unsigned NUM_ANT = CFG.num_ant;
  localparam int unsigned PAIR_W = $bits(ck_sample_pair_t);
  localparam int unsigned STIM_W = MAX_ANT + MAX_ANT * PAIR_W;
  localparam int unsigned BEAT_W = 2 * $bits(ck_lane_t);
  localparam int unsigned MAX_CYCLES = 1 << 18;
  localparam int unsigned INDEX_W = $clog2(MAX_CYCLES);
  localparam realtime HALF_PERIOD = 1.0;
  localparam realtime VIEW_DELAY = HALF_PERIOD / 2;

  logic            [ STIM_W-1:0] stim_mem      [MAX_CYCLES];
  logic                          ready_mem     [MAX_CYCLES];
  logic            [ STIM_W-1:0] stim_word;
  string                         dir;
  string                         beats_name;
  int                            beats_file;
  int                            events_file;
  logic            [       31:0] stim_index;
  logic            [       31:0] ready_index;
  logic                          streaming;
  logic                          ready_running;
  logic            [        2:0] last_strobes;

  // Counters behind the test's view
  logic            [       31:0] clock_cycle;
  logic            [       31:0] beats_taken;
  logic            [       31:0] stim_steps;
  logic                          stim_finished;

  // Device under test ports
  logic            [NUM_ANT-1:0] ant_valid;
  ck_sample_pair_t [NUM_ANT-1:0] ant_data;
  logic                          m_axis_tvalid;
  logic                          m_axis_tready;
  logic            [ BEAT_W-1:0] m_axis_tdata;
  logic                          m_axis_tlast;
  logic            [        2:0] m_axis_tuser;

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

  // Generate the clock
  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  // Count cycles from time zero
  initial clock_cycle = '0;
  always @(posedge clk) clock_cycle <= clock_cycle + 1;

  // Show the counters to the test a quarter period after the edge that moves them
  // The tests read them right at clock edges. A value that changes at the edge
  // reads old in one simulator and new in another.
  assign #VIEW_DELAY cycle = clock_cycle;
  assign #VIEW_DELAY beat_count = beats_taken;
  assign #VIEW_DELAY stim_cycles = stim_steps;
  assign #VIEW_DELAY stim_done = stim_finished;

  // Find the folder of the run files
  initial begin
    sva_errors  = '0;
    beats_file  = 0;
    events_file = 0;
    if (!$value$plusargs("top_dir=%s", dir)) begin
      $fatal(1, "harness: no +top_dir=FOLDER given");
    end
  end

  // Record beats, start runs and step them
  always @(posedge clk) begin

    // Record every accepted beat
    // A beat taken at the edge that starts a run was offered in the previous
    // run, so it goes to that run's records before they are closed.
    if (rst_n && m_axis_tvalid && m_axis_tready && beats_file != 0) begin
      $fdisplay(beats_file, "%0d %0d %h %0d %0d", beats_taken, clock_cycle, m_axis_tdata,
                m_axis_tlast, m_axis_tuser);
      $fflush(beats_file);
      beats_taken <= beats_taken + 1;
    end

    // Start a run, load its stimulus and open its records
    if (run_start) begin
      if (beats_file != 0) $fclose(beats_file);
      if (events_file != 0) $fclose(events_file);
      if (stim_length > MAX_CYCLES || ready_length > MAX_CYCLES) begin
        $fatal(1, "harness: run %0d longer than %0d cycles", run_id, MAX_CYCLES);
      end
      if (stim_length != 0) begin
        $readmemh($sformatf("%s/stim_%0d.hex", dir, run_id), stim_mem, 0, stim_length - 1);
      end
      if (ready_length != 0) begin
        $readmemh($sformatf("%s/ready_%0d.hex", dir, run_id), ready_mem, 0, ready_length - 1);
      end
      beats_name  = $sformatf("%s/beats_%0d.txt", dir, run_id);
      beats_file  = $fopen(beats_name, "w");
      events_file = $fopen($sformatf("%s/events_%0d.txt", dir, run_id), "w");
      if (beats_file == 0 || events_file == 0) begin
        $fatal(1, "harness: cannot open the records of run %0d", run_id);
      end
      $fdisplay(events_file, "%0d start %0d", clock_cycle, run_id);
      $fflush(events_file);
      stim_index <= '0;
      streaming <= (stim_length != 0);
      stim_finished <= (stim_length == 0);
      stim_steps <= '0;
      ready_index <= '0;
      ready_running <= !ready_on_valid;
      beats_taken <= '0;
    end else begin

      // Step the sample stream
      if (streaming) begin
        stim_index <= stim_index + 1;
        stim_steps <= stim_steps + 1;
        if (stim_index + 1 == stim_length) begin
          streaming <= 1'b0;
          stim_finished <= 1'b1;
        end
      end

      // Step the ready pattern
      if (ready_running || m_axis_tvalid) begin
        ready_running <= 1'b1;
        if (ready_index < ready_length) ready_index <= ready_index + 1;
      end
    end
  end

  // Start with no run
  initial begin
    streaming = 1'b0;
    stim_finished = 1'b0;
    stim_index = '0;
    stim_steps = '0;
    ready_index = '0;
    ready_running = 1'b0;
    beats_taken = '0;
    last_strobes = '0;
  end

  // Drive the antenna ports
  always_comb begin
    stim_word = streaming ? stim_mem[stim_index[INDEX_W-1:0]] : '0;
    for (int a = 0; a < NUM_ANT; a++) begin
      ant_valid[a] = stim_word[MAX_ANT*PAIR_W+a];
      ant_data[a]  = stim_word[a*PAIR_W+:PAIR_W];
    end
  end

  // Drive the stream ready
  always_comb begin
    if (ready_index < ready_length) begin
      m_axis_tready = ready_mem[ready_index[INDEX_W-1:0]];
    end else begin
      m_axis_tready = ready_default;
    end
  end

  // Record strobe and interrupt edges
  always @(posedge clk) begin
    if (events_file != 0) begin
      if (agc_freeze != last_strobes[0])
        $fdisplay(events_file, "%0d agc_freeze %0d", clock_cycle, agc_freeze);
      if (agc_release != last_strobes[1])
        $fdisplay(events_file, "%0d agc_release %0d", clock_cycle, agc_release);
      if (irq != last_strobes[2]) $fdisplay(events_file, "%0d irq %0d", clock_cycle, irq);
      if ({irq, agc_release, agc_freeze} != last_strobes) $fflush(events_file);
    end
    last_strobes <= {irq, agc_release, agc_freeze};
  end

  // Check the stream rules
  property stream_payload_held;
    @(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=>
        m_axis_tvalid && $stable(
        m_axis_tdata
    ) && $stable(
        m_axis_tlast
    ) && $stable(
        m_axis_tuser
    );
  endproperty

  property quiet_in_reset;
    @(posedge clk) !rst_n |-> !m_axis_tvalid && !pready && !agc_freeze && !agc_release && !irq;
  endproperty

  assert_stream_payload_held :
  assert property (stream_payload_held)
  else begin
    sva_errors <= sva_errors + 1;
    $error("harness: stream payload changed while tvalid was high and tready low, cycle %0d",
           clock_cycle);
  end

  assert_quiet_in_reset :
  assert property (quiet_in_reset)
  else begin
    sva_errors <= sva_errors + 1;
    $error("harness: output active in reset, cycle %0d", clock_cycle);
  end

  // Keep the test's view off the clock edges
  // The check uses the clock's phase, not the edge events, so it fires in every simulator.
  always @(cycle or beat_count or stim_cycles or stim_done) begin
    if ($realtime > 0 && $realtime / HALF_PERIOD == $floor($realtime / HALF_PERIOD)) begin
      sva_errors <= sva_errors + 1;
      $error("harness: a counter read by the test moved at a clock edge, time %0t", $realtime);
    end
  end

endmodule
