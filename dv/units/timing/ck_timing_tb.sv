// Fine timing testbench

module ck_timing_tb;
  import ck_pkg::*;

  localparam ck_cfg_t CFG = CK_CFG_BUILD;
  localparam int unsigned NUM_ANT = CFG.num_ant;
  localparam int unsigned PAIR_W = $bits(ck_derot_pair_t);
  localparam int unsigned ENTRY_W = 1 + NUM_ANT * PAIR_W;
  localparam int unsigned MAX_ENTRIES = 655360;
  localparam int unsigned MAX_CASES = 256;
  localparam int unsigned CASE_WORDS = 30;
  localparam int unsigned DECISION_WORDS = 6;
  localparam int unsigned MAX_DECISIONS = 2;
  localparam int unsigned POSITIONS_FREE = 4;
  localparam int unsigned DRAIN_CYCLES = 80;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned ORIGIN_DELAY = 64;
  localparam logic [PIDX_W-1:0] ORIGIN_FLIP = PIDX_W'(1) << (PIDX_W - 2);

  // Words of one case in the case table
  typedef enum int unsigned {
    W_FIRST,
    W_ENTRIES,
    W_PIDX_BASE,
    W_FALL,
    W_FALL2,
    W_ABORT,
    W_RESET,
    W_FALL_SIDX,
    W_SLOT,
    W_NC,
    W_BACKOFF,
    W_OFFSET,
    W_LEN,
    W_TOL,
    W_FRAC,
    W_FALL2_SIDX,
    W_ORIGIN,
    W_COUNT,
    W_FLAGS,
    W_START,
    W_ESTIMATE,
    W_THETA1,
    W_THETA2,
    W_P1
  } word_e;

  logic                         clk;
  logic                         rst_n;
  ck_ctx_slots_t                ctx_slots;
  logic                         pkt;
  ck_long_coef_t                long_coef;
  logic                         fall_valid;
  logic           [ SIDX_W-1:0] fall_sidx;
  logic           [ PIDX_W-1:0] acq_origin;
  logic                         rot_valid;
  logic           [ PIDX_W-1:0] rot_pidx;
  ck_derot_pair_t               rot_data       [                   NUM_ANT];
  logic                         search_abort;
  logic                         dec_valid;
  logic                         dec_ok;
  logic           [        2:0] dec_reason;
  logic           [ SIDX_W-1:0] dec_start_sidx;
  logic           [ SIDX_W-1:0] dec_estimate;
  logic           [ SIDX_W-1:0] dec_theta1;
  logic           [ SIDX_W-1:0] dec_theta2;
  logic           [ SIDX_W-1:0] dec_p1;

  logic           [ENTRY_W-1:0] stimulus       [               MAX_ENTRIES];
  logic           [       31:0] cases          [1 + MAX_CASES * CASE_WORDS];
  logic           [        3:0] coef_codes     [                     FFT_N];
  string                        case_dir;
  int                           results;
  int                           trace;
  logic signed    [       11:0] trace_fr       [                         4];
  int                           energy_trace;
  int                           case_index;
  int                           errors;
  int                           tick;
  int                           dec_count;
  int                           dec_tick       [             MAX_DECISIONS];
  logic                         dec_ok_seen    [             MAX_DECISIONS];
  logic           [        2:0] dec_reason_seen[             MAX_DECISIONS];
  logic           [ SIDX_W-1:0] dec_seen       [             MAX_DECISIONS] [5];
  int                           abort_metric;
  int                           abort_energy;
  int                           reopen_metric;
  int                           reopen_energy;

  // Run the clock
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Trace the path metric and the first antenna's rounded correlations
  assign trace_fr[0] = u_dut.metric_fr[0][0][0];
  assign trace_fr[1] = u_dut.metric_fr[0][0][1];
  assign trace_fr[2] = u_dut.metric_fr[1][0][0];
  assign trace_fr[3] = u_dut.metric_fr[1][0][1];

  always @(posedge clk) begin
    if (trace != 0 && u_dut.metric_valid) begin
      $fwrite(trace, "%0d %0d %0d %0d %0d %0d %0d %0d %0d\n", case_index, tick, u_dut.metric_pidx,
              u_dut.metric_lambda[0], u_dut.metric_lambda[1], trace_fr[0], trace_fr[1],
              trace_fr[2], trace_fr[3]);
    end
  end

  // Trace the energy metric
  always @(posedge clk) begin
    if (energy_trace != 0 && u_dut.energy_valid) begin
      $fwrite(energy_trace, "%0d %0d %0d %0d %0d\n", case_index, tick, u_dut.energy_pidx,
              u_dut.energy_sum[0], u_dut.energy_sum[1]);
    end
  end

  // Read one word of the current case
  function automatic logic [31:0] word(input int index, input word_e name);
    return cases[1+index*CASE_WORDS+int'(name)];
  endfunction

  // Read one word of an expected decision
  function automatic logic [31:0] decision_word(input int index, input int k, input word_e name);
    return cases[1+index*CASE_WORDS+int'(name)+k*DECISION_WORDS];
  endfunction

  // Name the pair a stream presents, or -1 while it is idle
  function automatic int stream_pair(input logic valid, input logic [PIDX_W-1:0] pidx);
    return valid ? int'(pidx) : -1;
  endfunction

  // Set the context of the case, the other slot with settings that would fail
  task automatic set_context(input int index);
    logic slot;
    slot = word(index, W_SLOT) >> 1;
    pkt = slot;
    ctx_slots = '0;
    ctx_slots[slot].cp_long = word(index, W_SLOT) & 1;
    ctx_slots[slot].timing.nc = 7'(word(index, W_NC));
    ctx_slots[slot].timing.backoff = 8'(word(index, W_BACKOFF));
    ctx_slots[slot].timing.search_offset = 12'(word(index, W_OFFSET));
    ctx_slots[slot].timing.search_len = 10'(word(index, W_LEN));
    ctx_slots[slot].timing.tol = 7'(word(index, W_TOL));
    ctx_slots[slot].timing.ls2_peak_frac = 8'(word(index, W_FRAC));
    ctx_slots[!slot].cp_long = !ctx_slots[slot].cp_long;
    ctx_slots[!slot].timing.nc = 7'd1;
    ctx_slots[!slot].timing.search_len = 10'd1;
    fall_sidx = SIDX_W'(word(index, W_FALL_SIDX));
  endtask

  // Stream one case, a pair or a gap per cycle, with its events
  task automatic stream(input int index);
    int first;
    int entries;
    logic [PIDX_W-1:0] next_pidx;
    first = int'(word(index, W_FIRST));
    entries = int'(word(index, W_ENTRIES));
    next_pidx = PIDX_W'(word(index, W_PIDX_BASE));
    tick = 0;
    dec_count = 0;
    abort_metric = -1;
    abort_energy = -1;
    reopen_metric = -1;
    reopen_energy = -1;
    for (int e = 0; e < entries + DRAIN_CYCLES; e++) begin
      @(negedge clk);

      // Keep the first decisions
      if (dec_valid && dec_count < MAX_DECISIONS) begin
        dec_tick[dec_count] = tick;
        dec_ok_seen[dec_count] = dec_ok;
        dec_reason_seen[dec_count] = dec_reason;
        dec_seen[dec_count] = '{dec_start_sidx, dec_estimate, dec_theta1, dec_theta2, dec_p1};
      end
      if (dec_valid) begin
        dec_count++;
      end

      // Note where the metric streams stand when the search is dropped and reopened
      if (e == int'(word(index, W_ABORT))) begin
        abort_metric = stream_pair(u_dut.metric_valid, u_dut.metric_pidx);
        abort_energy = stream_pair(u_dut.energy_valid, u_dut.energy_pidx);
      end
      if (e == int'(word(index, W_FALL2))) begin
        reopen_metric = stream_pair(u_dut.metric_valid, u_dut.metric_pidx);
        reopen_energy = stream_pair(u_dut.energy_valid, u_dut.energy_pidx);
      end
      rot_valid = 1'b0;
      if (e < entries) begin
        rot_valid = stimulus[first+e][ENTRY_W-1];
        for (int a = 0; a < NUM_ANT; a++) begin
          rot_data[a] = stimulus[first+e][a*PAIR_W+:PAIR_W];
        end
        if (rot_valid) begin
          rot_pidx  = next_pidx;
          next_pidx = next_pidx + 1'b1;
        end
      end
      if (e == int'(word(index, W_FALL2))) begin
        fall_sidx = SIDX_W'(word(index, W_FALL2_SIDX));
      end
      fall_valid   = e == int'(word(index, W_FALL)) || e == int'(word(index, W_FALL2));
      search_abort = e == int'(word(index, W_ABORT));

      // Show a stale origin until well after the fall, as the derotator does when its
      // acquisition strobe comes after the fall
      acq_origin   = PIDX_W'(word(index, W_ORIGIN));
      if (e < int'(word(index, W_FALL)) + ORIGIN_DELAY) begin
        acq_origin = acq_origin ^ ORIGIN_FLIP;
      end
      if (e >= int'(word(index, W_RESET)) && e < int'(word(index, W_RESET)) + RESET_CYCLES) begin
        rst_n = 1'b0;
      end else begin
        rst_n = 1'b1;
      end
      tick++;
    end
  endtask

  // Compare each decision with the model's
  task automatic compare(input int index);
    logic [SIDX_W-1:0] expected[5];
    logic [31:0] flags;
    int expected_count;
    int kept;
    kept = dec_count < MAX_DECISIONS ? dec_count : MAX_DECISIONS;
    expected_count = int'(word(index, W_COUNT));
    if (dec_count != expected_count) begin
      $error("case %0d: %0d decisions, expected %0d", index, dec_count, expected_count);
      errors++;
    end else begin
      for (int k = 0; k < kept; k++) begin
        flags = decision_word(index, k, W_FLAGS);
        expected = '{
            SIDX_W'(decision_word(index, k, W_START)),
            SIDX_W'(decision_word(index, k, W_ESTIMATE)),
            SIDX_W'(decision_word(index, k, W_THETA1)),
            SIDX_W'(decision_word(index, k, W_THETA2)),
            SIDX_W'(decision_word(index, k, W_P1))
        };

        // Positions of a search that opened after its windows carry no meaning
        if (flags[POSITIONS_FREE]) begin
          expected = dec_seen[k];
        end
        if (dec_ok_seen[k] != flags[3] || dec_reason_seen[k] != flags[2:0] ||
            dec_seen[k] != expected) begin
          $error(
              "case %0d: decision %0d ok %0d reason %0d start %0d theta1 %0d theta2 %0d p1 %0d differs",
              index, k, dec_ok_seen[k], dec_reason_seen[k], dec_seen[k][0], dec_seen[k][2],
              dec_seen[k][3], dec_seen[k][4]);
          errors++;
        end
      end
    end

    // Write every kept decision and where the streams stood
    $fwrite(results, "case %0d count %0d abort_metric %0d abort_energy %0d", index, dec_count,
            abort_metric, abort_energy);
    $fwrite(results, " reopen_metric %0d reopen_energy %0d\n", reopen_metric, reopen_energy);
    for (int k = 0; k < kept; k++) begin
      $fwrite(results, "case %0d decision %0d ok %0d reason %0d start %0d estimate %0d", index, k,
              dec_ok_seen[k], dec_reason_seen[k], dec_seen[k][0], dec_seen[k][1]);
      $fwrite(results, " theta1 %0d theta2 %0d p1 %0d tick %0d\n", dec_seen[k][2], dec_seen[k][3],
              dec_seen[k][4], dec_tick[k]);
    end
  endtask

  // Run every case from reset
  initial begin
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) begin
      $fatal(1, "ck_timing_tb: no +CASE_DIR");
    end
    $readmemh({case_dir, "/stimulus.hex"}, stimulus);
    $readmemh({case_dir, "/cases.hex"}, cases);
    $readmemh({case_dir, "/coef.hex"}, coef_codes);
    for (int n = 0; n < FFT_N; n++) begin
      long_coef[n][0] = coef_codes[n][1:0];
      long_coef[n][1] = coef_codes[n][3:2];
    end
    trace = 0;
    energy_trace = 0;
    results = $fopen({case_dir, "/results.txt"}, "w");
    trace = $fopen({case_dir, "/metric.txt"}, "w");
    energy_trace = $fopen({case_dir, "/energy.txt"}, "w");
    errors = 0;
    rot_valid = 1'b0;
    rot_pidx = '0;
    fall_valid = 1'b0;
    acq_origin = '0;
    search_abort = 1'b0;
    for (int k = 0; k < MAX_DECISIONS; k++) begin
      dec_tick[k] = 0;
      dec_ok_seen[k] = 1'b0;
      dec_reason_seen[k] = '0;
      dec_seen[k] = '{default: '0};
    end
    for (int a = 0; a < NUM_ANT; a++) begin
      rot_data[a] = '0;
    end

    // Refuse a case table or stimulus that the arrays cut short
    if (cases[0] > MAX_CASES) begin
      $fatal(1, "ck_timing_tb: %0d cases, room for %0d", cases[0], MAX_CASES);
    end
    for (int index = 0; index < int'(cases[0]); index++) begin
      if (word(index, W_FIRST) + word(index, W_ENTRIES) > MAX_ENTRIES) begin
        $fatal(1, "ck_timing_tb: case %0d ends past entry %0d", index, MAX_ENTRIES);
      end
    end

    for (int index = 0; index < int'(cases[0]); index++) begin
      case_index = index;
      set_context(index);
      rst_n = 1'b0;
      repeat (RESET_CYCLES) @(negedge clk);
      rst_n = 1'b1;
      @(negedge clk);
      $display("ck_timing_tb: case %0d, %0d cycles", index, word(index, W_ENTRIES));
      stream(index);
      compare(index);
    end
    $fclose(results);
    $fclose(trace);
    $fclose(energy_trace);
    if (errors != 0) begin
      $fatal(1, "ck_timing_tb: %0d case(s) differ from the model", errors);
    end
    $display("ck_timing_tb: %0d cases match the model", cases[0]);
    $finish;
  end

  ck_timing #(
      .CFG(CFG)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx_slots     (ctx_slots),
      .pkt           (pkt),
      .long_coef     (long_coef),
      .fall_valid    (fall_valid),
      .fall_sidx     (fall_sidx),
      .acq_origin    (acq_origin),
      .rot_valid     (rot_valid),
      .rot_pidx      (rot_pidx),
      .rot_data      (rot_data),
      .search_abort  (search_abort),
      .dec_valid     (dec_valid),
      .dec_ok        (dec_ok),
      .dec_reason    (dec_reason),
      .dec_start_sidx(dec_start_sidx),
      .dec_estimate  (dec_estimate),
      .dec_theta1    (dec_theta1),
      .dec_theta2    (dec_theta2),
      .dec_p1        (dec_p1)
  );

endmodule
