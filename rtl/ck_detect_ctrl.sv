// Packet detector control

module ck_detect_ctrl
  import ck_pkg::*;
  import ck_detect_pkg::*;
#(
    parameter int unsigned RUN_W   = 8,
    parameter int unsigned COUNT_W = 12
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   pair_valid,
    input  logic [            1:0] plat,
    input  logic [            1:0] conf,
    input  logic [DET_SHIFT_W-1:0] shift     [2],
    input  logic [     PIDX_W-1:0] pidx,
    input  logic                   arm_now,
    input  logic                   rearm_now,
    input  logic [      RUN_W-1:0] hold,
    input  logic [    COUNT_W-1:0] length,
    input  logic [    COUNT_W-1:0] timeout,
    output logic [            1:0] trigger,
    output logic [            1:0] abandon,
    output logic [            1:0] add,
    output logic [            1:0] acc_end,
    output logic [            1:0] fall,
    output logic [DET_SHIFT_W-1:0] acc_shift [2],
    output logic [     SIDX_W-1:0] fall_start,
    output logic                   idle
);

  localparam int unsigned ACC_SHIFT_DROP = DET_ACC_NORM_W - DET_NORM_W;

  typedef enum logic [2:0] {
    DET_IDLE   = 3'd0,
    DET_SEARCH = 3'd1,
    DET_ACC    = 3'd2,
    DET_FALL   = 3'd3,
    DET_DONE   = 3'd4
  } det_state_e;

  // Where a down-counter stands after some samples of the pair
  typedef enum logic [2:0] {
    COUNT_KEEP      = 3'd0,
    COUNT_DEC1      = 3'd1,
    COUNT_DEC2      = 3'd2,
    COUNT_LOAD      = 3'd3,
    COUNT_LOAD_DEC1 = 3'd4,
    COUNT_LOAD_DEC2 = 3'd5
  } count_e;

  typedef struct packed {
    det_state_e             state;
    logic                   in_run;
    logic [DET_SHIFT_W-1:0] acc_shift;
    logic                   confirmed;
    logic [SIDX_W-1:0]      fall_start;
    count_e                 run;
    count_e                 acc;
    count_e                 time_left;
  } view_t;

  typedef struct packed {
    logic trigger;
    logic abandon;
    logic add;
    logic acc_end;
    logic fall;
  } event_t;

  // Tests of each counter at its register value, one below it, its load value and one below that
  typedef struct packed {
    logic [3:0] run_one;
    logic [3:0] acc_one;
    logic [3:0] time_low;
  } flags_t;

  det_state_e state_q;
  logic in_run_q;
  logic [DET_SHIFT_W-1:0] acc_shift_q;
  logic confirmed_q;
  logic [SIDX_W-1:0] fall_start_q;
  logic [RUN_W-1:0] run_left_q;
  logic [COUNT_W-1:0] acc_left_q;
  logic [COUNT_W-1:0] time_left_q;

  view_t view_start;
  view_t view_mid;
  view_t view_end;
  flags_t flags;
  logic [RUN_W-1:0] hold_q;
  logic [COUNT_W-1:0] length_q;
  logic [COUNT_W-1:0] timeout_q;
  logic [5:0] load_tests_q;
  logic [5:0][COUNT_W-1:0] run_candidates;
  logic [5:0][COUNT_W-1:0] acc_candidates;
  logic [5:0][COUNT_W-1:0] time_candidates;
  event_t step_events[2];
  event_t events[2];

  // Move a counter one sample on
  function automatic count_e count_down(input count_e mode);
    case (mode)
      COUNT_KEEP: return COUNT_DEC1;
      COUNT_DEC1, COUNT_DEC2: return COUNT_DEC2;
      COUNT_LOAD: return COUNT_LOAD_DEC1;
      COUNT_LOAD_DEC1, COUNT_LOAD_DEC2: return COUNT_LOAD_DEC2;
      default: return COUNT_KEEP;
    endcase
  endfunction

  // Pick the test that matches where a counter stands
  function automatic logic count_test(input count_e mode, input logic [3:0] tests);
    case (mode)
      COUNT_KEEP: return tests[0];
      COUNT_DEC1: return tests[1];
      COUNT_LOAD: return tests[2];
      COUNT_LOAD_DEC1: return tests[3];
      COUNT_DEC2, COUNT_LOAD_DEC2: return 1'b0;
      default: return 1'b0;
    endcase
  endfunction

  // Select a counter's next value among its candidates
  // The candidates come straight from registers, so the subtractions run beside the steps.
  function automatic logic [COUNT_W-1:0] count_select(input count_e mode,
                                                      input logic [5:0][COUNT_W-1:0] candidates);
    case (mode)
      COUNT_KEEP: return candidates[0];
      COUNT_DEC1: return candidates[1];
      COUNT_DEC2: return candidates[2];
      COUNT_LOAD: return candidates[3];
      COUNT_LOAD_DEC1: return candidates[4];
      COUNT_LOAD_DEC2: return candidates[5];
      default: return candidates[0];
    endcase
  endfunction

  // List a counter's candidates, stopping at zero when asked
  function automatic logic [5:0][COUNT_W-1:0] count_candidates(
      input logic [COUNT_W-1:0] value, input logic [COUNT_W-1:0] load, input logic floor);
    logic [5:0][COUNT_W-1:0] list;
    list[0] = value;
    list[1] = floor && value == '0 ? '0 : value - 1'b1;
    list[2] = floor && value <= COUNT_W'(1'b1) ? '0 : value - COUNT_W'(2'd2);
    list[3] = load;
    list[4] = floor && load == '0 ? '0 : load - 1'b1;
    list[5] = floor && load <= COUNT_W'(1'b1) ? '0 : load - COUNT_W'(2'd2);
    return list;
  endfunction

  // Take one sample through the control
  // Counters count down to one, so every decision is a compare of registers with constants.
  function automatic void step(input view_t current, input logic plateau, input logic confirm,
                               input logic [DET_SHIFT_W-1:0] shift_value,
                               input logic [SIDX_W-1:0] sidx, input flags_t tests,
                               output view_t next, output event_t sample_events);
    logic timed_out;
    next = current;
    sample_events = '0;

    case (current.state)
      DET_SEARCH: begin
        if (!plateau) begin
          next.run = COUNT_LOAD;
        end else if (count_test(current.run, tests.run_one)) begin
          next.state = DET_ACC;
          next.confirmed = 1'b0;
          next.acc_shift = shift_value > DET_SHIFT_W'(ACC_SHIFT_DROP) ?
              shift_value - DET_SHIFT_W'(ACC_SHIFT_DROP) : '0;
          next.acc = COUNT_LOAD;
          next.time_left = COUNT_LOAD;
          sample_events.trigger = 1'b1;
        end else begin
          next.run = count_down(current.run);
        end
      end
      DET_ACC: begin
        next.time_left = count_down(current.time_left);
        if (!plateau) begin
          next.state = DET_SEARCH;
          next.run = COUNT_LOAD;
          sample_events.abandon = 1'b1;
        end else begin
          sample_events.add = 1'b1;
          next.confirmed = current.confirmed || confirm;
          if (!count_test(current.acc, tests.acc_one)) begin
            next.acc = count_down(current.acc);
          end else if (next.confirmed) begin
            next.state = DET_FALL;
            next.run = COUNT_LOAD;
            next.in_run = 1'b0;
            sample_events.acc_end = 1'b1;
          end else begin
            next.state = DET_SEARCH;
            next.run = COUNT_LOAD;
            sample_events.abandon = 1'b1;
          end
        end
      end
      DET_FALL: begin
        timed_out = count_test(current.time_left, tests.time_low);
        next.time_left = count_down(current.time_left);
        if (plateau) begin
          next.run = COUNT_LOAD;
          next.in_run = 1'b0;
        end else begin
          next.in_run = 1'b1;
          if (!current.in_run) begin
            next.fall_start = sidx;
          end
          if (count_test(current.run, tests.run_one)) begin
            next.state = DET_DONE;
            sample_events.fall = 1'b1;
          end else begin
            next.run = count_down(current.run);
          end
        end
        if (!sample_events.fall && timed_out) begin
          next.state = DET_SEARCH;
          next.run = COUNT_LOAD;
          sample_events.abandon = 1'b1;
        end
      end
      DET_IDLE, DET_DONE: begin
      end
      default: begin
      end
    endcase
  endfunction

  assign run_candidates  = count_candidates(COUNT_W'(run_left_q), COUNT_W'(hold_q), 1'b0);
  assign acc_candidates  = count_candidates(acc_left_q, length_q, 1'b0);
  assign time_candidates = count_candidates(time_left_q, timeout_q, 1'b1);

  // Register the load values with their tests
  // Counts load from these copies and not from the ports, because the settings change live and a
  // count must take its load value and its end tests from the same setting.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
      length_q <= '0;
      timeout_q <= '0;
      load_tests_q <= '0;
    end else begin
      hold_q <= hold;
      length_q <= length;
      timeout_q <= timeout;
      load_tests_q <= {
        hold == RUN_W'(2'd2),
        hold == RUN_W'(1'b1),
        length == COUNT_W'(2'd2),
        length == COUNT_W'(1'b1),
        timeout <= COUNT_W'(2'd2),
        timeout <= COUNT_W'(1'b1)
      };
    end
  end

  // Test the counters against their constants
  always_comb begin
    flags.run_one = {load_tests_q[5:4], run_left_q == RUN_W'(2'd2), run_left_q == RUN_W'(1'b1)};
    flags.acc_one = {load_tests_q[3:2], acc_left_q == COUNT_W'(2'd2), acc_left_q == COUNT_W'(1'b1)};
    flags.time_low = {
      load_tests_q[1:0], time_left_q <= COUNT_W'(2'd2), time_left_q <= COUNT_W'(1'b1)
    };
  end

  // Apply rearm, then take both samples in order
  // The arm level only masks the result, which keeps it off the path through both samples.
  always_comb begin
    view_start = '{
        state: state_q,
        in_run: in_run_q,
        acc_shift: acc_shift_q,
        confirmed: confirmed_q,
        fall_start: fall_start_q,
        run: COUNT_KEEP,
        acc: COUNT_KEEP,
        time_left: COUNT_KEEP
    };
    if (state_q == DET_IDLE || (rearm_now && state_q == DET_DONE)) begin
      view_start.state = DET_SEARCH;
      view_start.run   = COUNT_LOAD;
    end
    view_mid = view_start;
    view_end = view_start;
    step_events[0] = '0;
    step_events[1] = '0;
    if (pair_valid) begin
      step(view_start, plat[0], conf[0], shift[0], {pidx, 1'b0}, flags, view_mid, step_events[0]);
      step(view_mid, plat[1], conf[1], shift[1], {pidx, 1'b1}, flags, view_end, step_events[1]);
    end
    events[0] = arm_now ? step_events[0] : '0;
    events[1] = arm_now ? step_events[1] : '0;
  end

  // Update the state and the counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= DET_IDLE;
      in_run_q <= 1'b0;
      acc_shift_q <= '0;
      confirmed_q <= 1'b0;
      fall_start_q <= '0;
      run_left_q <= '0;
      acc_left_q <= '0;
      time_left_q <= '0;
    end else begin
      state_q <= arm_now ? view_end.state : DET_IDLE;
      in_run_q <= view_end.in_run;
      acc_shift_q <= view_end.acc_shift;
      confirmed_q <= view_end.confirmed;
      fall_start_q <= view_end.fall_start;
      run_left_q <= RUN_W'(count_select(view_end.run, run_candidates));
      acc_left_q <= count_select(view_end.acc, acc_candidates);
      time_left_q <= count_select(view_end.time_left, time_candidates);
    end
  end

  // Drive the outputs
  for (genvar j = 0; j < 2; j++) begin : g_events
    assign trigger[j] = events[j].trigger;
    assign abandon[j] = events[j].abandon;
    assign add[j] = events[j].add;
    assign acc_end[j] = events[j].acc_end;
    assign fall[j] = events[j].fall;
  end

  assign acc_shift[0] = view_mid.acc_shift;
  assign acc_shift[1] = view_end.acc_shift;
  assign fall_start = fall_start_q;
  assign idle = state_q == DET_IDLE;

  // Assertions
`ifndef SYNTHESIS
  // The second sample can fall right after an accumulation ended on the first one
  property p_fall_in_fall_state;
    @(posedge clk) disable iff (!rst_n)
      (fall[0] |-> state_q == DET_FALL) and (fall[1] |-> state_q inside {DET_ACC, DET_FALL});
  endproperty
  assert property (p_fall_in_fall_state)
  else $error("ck_detect_ctrl: fall outside the fall state");

  property p_one_trigger_per_pair;
    @(posedge clk) disable iff (!rst_n) !(&trigger);
  endproperty
  assert property (p_one_trigger_per_pair)
  else $error("ck_detect_ctrl: two triggers in one pair");

  property p_counters_not_empty;
    @(posedge clk) disable iff (!rst_n)
      state_q == DET_ACC |-> acc_left_q != '0 && run_left_q <= hold_q;
  endproperty
  assert property (p_counters_not_empty)
  else $error("ck_detect_ctrl: accumulation counter ran out");

  // Check that no count steps below one
  function automatic logic count_wraps(input count_e mode, input logic [COUNT_W-1:0] value,
                                       input logic [COUNT_W-1:0] load);
    case (mode)
      COUNT_DEC1: return value < COUNT_W'(2'd2);
      COUNT_DEC2: return value < COUNT_W'(2'd3);
      COUNT_LOAD_DEC1: return load < COUNT_W'(2'd2);
      COUNT_LOAD_DEC2: return load < COUNT_W'(2'd3);
      default: return 1'b0;
    endcase
  endfunction

  logic run_wraps;
  logic acc_wraps;
  assign run_wraps = count_wraps(view_end.run, COUNT_W'(run_left_q), COUNT_W'(hold_q));
  assign acc_wraps = count_wraps(view_end.acc, acc_left_q, length_q);

  property p_counts_never_wrap;
    @(posedge clk) disable iff (!rst_n) !run_wraps && !acc_wraps;
  endproperty
  assert property (p_counts_never_wrap)
  else $error("ck_detect_ctrl: a count stepped below one");
`endif

endmodule
