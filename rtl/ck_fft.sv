// Streaming 512-point FFT

module ck_fft
  import ck_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_BUILD,
    parameter type in_pair_t = ck_derot_pair_t,
    parameter type out_pair_t = ck_bin_pair_t,
    parameter type tag_t = ck_tag_t
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_valid,
    input  logic                           in_first,
    input  in_pair_t                       in_data,
    input  tag_t                           in_tag,
    input  ck_ctx_slots_t                  ctx_slots,
    output logic                           fft_valid,
    output logic                           fft_first,
    output logic                           fft_last,
    output logic          [PAIR_IDX_W-1:0] fft_k,
    output out_pair_t                      fft_data,
    output tag_t                           fft_tag,
    output logic          [     EXP_W-1:0] fft_exp,
    output logic                           fft_ovf
);

  localparam int unsigned IN_W = $bits(in_pair_t) / 4;
  localparam int unsigned DATA_W = 18;
  localparam int unsigned IN_ALIGN = DATA_W - IN_W;
  localparam int unsigned NUM_PAIRS = 4;
  localparam int unsigned STEPS_PER_PAIR = 3;
  localparam int unsigned FINAL_STEP = NUM_PAIRS * STEPS_PER_PAIR;
  localparam int unsigned NUM_STEPS = FINAL_STEP + 1;
  localparam int unsigned ROTATE_LATENCY = CMUL_LATENCY + 3;
  localparam int unsigned FINAL_LATENCY = 2;
  localparam int unsigned BUTTERFLY_LATENCY = 2;
  localparam int unsigned TURN_LATENCY = 1;
  localparam logic [PAIR_IDX_W-1:0] LAST_INDEX = PAIR_IDX_W'(PAIRS_PER_SYMBOL - 1);
  localparam logic [PAIR_IDX_W-1:0] INDEX_STEP = 1;

  typedef struct packed {
    logic signed [DATA_W-1:0] im;
    logic signed [DATA_W-1:0] re;
  } word_t;

  typedef struct packed {
    tag_t                tag;
    logic [FFT_LOG2-1:0] shift;
    logic [EXP_W-1:0]    exponent;
  } window_t;

  // Return the span of a lane stage
  function automatic int unsigned span(input int unsigned stage);
    return 2 ** (FFT_LOG2 - 2 - stage);
  endfunction

  // Return the latency of one step of the chain
  function automatic int unsigned step_delay(input int unsigned step);
    int unsigned pair;
    pair = step / STEPS_PER_PAIR;
    if (step == FINAL_STEP) begin
      return FINAL_LATENCY;
    end
    case (step % STEPS_PER_PAIR)
      0: return span(2 * pair) + BUTTERFLY_LATENCY;
      1: return span(2 * pair + 1) + BUTTERFLY_LATENCY + TURN_LATENCY;
      default: return ROTATE_LATENCY;
    endcase
  endfunction

  // Return the latency from in_first to fft_first
  function automatic int unsigned total_latency();
    int unsigned total;
    total = 1;
    for (int unsigned step = 0; step < NUM_STEPS; step++) begin
      total += step_delay(step);
    end
    return total;
  endfunction

  localparam int unsigned LATENCY = total_latency();

  // Count the stages that shift
  function automatic logic [EXP_W-1:0] shift_count(input logic [FFT_LOG2-1:0] shift);
    logic [EXP_W-1:0] count;
    count = '0;
    for (int unsigned s = 0; s < FFT_LOG2; s++) begin
      count += EXP_W'(shift[s]);
    end
    return count;
  endfunction

  logic                      head_valid;
  logic                      head_first;
  logic     [PAIR_IDX_W-1:0] head_index;
  window_t                   head_window;
  in_pair_t                  head_data;
  logic     [  FFT_LOG2-1:0] schedule;

  logic                      final_next_valid;
  logic     [PAIR_IDX_W-1:0] final_next_k;
  logic                      head_next_valid;
  logic     [PAIR_IDX_W-1:0] head_next_index;
  logic                      step_next_valid  [NUM_STEPS+1];
  logic     [PAIR_IDX_W-1:0] step_next_index  [NUM_STEPS+1];
  logic                      step_valid       [NUM_STEPS+1];
  logic                      step_first       [NUM_STEPS+1];
  logic                      step_last        [NUM_STEPS+1];
  logic     [PAIR_IDX_W-1:0] step_index       [NUM_STEPS+1];
  window_t                   step_window      [NUM_STEPS+1];
  logic                      step_ovf         [NUM_STEPS+1];
  logic                      step_sat         [  NUM_STEPS];
  word_t    [           1:0] step_data        [  NUM_STEPS];

  // Register the window pairs
  always_comb begin
    head_next_valid = in_valid;
    if (in_first) begin
      head_next_index = '0;
    end else if (in_valid) begin
      head_next_index = head_index + INDEX_STEP;
    end else begin
      head_next_index = head_index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
      head_first <= 1'b0;
      head_index <= '0;
    end else begin
      head_valid <= head_next_valid;
      head_first <= in_first;
      head_index <= head_next_index;
    end
  end

  always_ff @(posedge clk) begin
    head_data <= in_data;
  end

  // Sample the tag and schedule with the first pair
  assign schedule = ctx_slots[in_tag.pkt].fft_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_window <= '0;
    end else if (in_first) begin
      head_window.tag      <= in_tag;
      head_window.shift    <= schedule;
      head_window.exponent <= shift_count(schedule);
    end
  end

  assign step_next_valid[0] = head_next_valid;
  assign step_next_index[0] = head_next_index;
  assign step_valid[0] = head_valid;
  assign step_first[0] = head_first;
  assign step_last[0] = head_valid && head_index == LAST_INDEX;
  assign step_index[0] = head_index;
  assign step_window[0] = head_window;
  assign step_ovf[0] = 1'b0;

  // Align the samples to the top of the lane word
  // Lane 0 takes the even samples and lane 1 the odd samples.
  for (genvar lane = 0; lane < 2; lane++) begin : g_align
    assign step_data[0][lane].re = $signed({head_data[lane].re, {IN_ALIGN{1'b0}}});
    assign step_data[0][lane].im = $signed({head_data[lane].im, {IN_ALIGN{1'b0}}});
  end

  // Run the lane stages in pairs, each pair followed by a rotation
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair
    localparam int unsigned STAGE_A = 2 * pair;
    localparam int unsigned STAGE_B = 2 * pair + 1;
    localparam int unsigned STEP = STEPS_PER_PAIR * pair;

    logic [1:0] sat_a;
    logic [1:0] sat_b;

    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
      ck_fft_stage #(
          .DELAY (span(STAGE_A)),
          .ROTATE(1'b0),
          .word_t(word_t)
      ) u_stage_a (
          .clk       (clk),
          .rst_n     (rst_n),
          .next_valid(step_next_valid[STEP]),
          .next_index(step_next_index[STEP]),
          .in_shift  (step_window[STEP].shift[STAGE_A]),
          .in_data   (step_data[STEP][lane]),
          .out_data  (step_data[STEP+1][lane]),
          .out_sat   (sat_a[lane])
      );

      ck_fft_stage #(
          .DELAY (span(STAGE_B)),
          .ROTATE(1'b1),
          .word_t(word_t)
      ) u_stage_b (
          .clk       (clk),
          .rst_n     (rst_n),
          .next_valid(step_next_valid[STEP+1]),
          .next_index(step_next_index[STEP+1]),
          .in_shift  (step_window[STEP+1].shift[STAGE_B]),
          .in_data   (step_data[STEP+1][lane]),
          .out_data  (step_data[STEP+2][lane]),
          .out_sat   (sat_b[lane])
      );
    end

    assign step_sat[STEP]   = |sat_a;
    assign step_sat[STEP+1] = |sat_b;

    ck_fft_rotate #(
        .STAGE (STAGE_B),
        .word_t(word_t)
    ) u_rotate (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(step_valid[STEP+2]),
        .in_index(step_index[STEP+2]),
        .in_data (step_data[STEP+2]),
        .out_data(step_data[STEP+3]),
        .out_sat (step_sat[STEP+2])
    );
  end

  // Combine the lane spectra
  ck_fft_final #(
      .word_t    (word_t),
      .out_pair_t(out_pair_t)
  ) u_final (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(step_valid[FINAL_STEP]),
      .in_first(step_first[FINAL_STEP]),
      .in_shift(step_window[FINAL_STEP].shift[FFT_LOG2-1]),
      .in_data (step_data[FINAL_STEP]),
      .out_data(fft_data),
      .out_sat (step_sat[FINAL_STEP])
  );

  // Time every step of the chain
  for (genvar step = 0; step < NUM_STEPS; step++) begin : g_step
    ck_fft_window #(
        .DELAY    (step_delay(step)),
        .payload_t(window_t)
    ) u_window (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_first   (step_first[step]),
        .in_last    (step_last[step]),
        .in_payload (step_window[step]),
        .in_ovf     (step_ovf[step]),
        .event_sat  (step_sat[step]),
        .next_valid (step_next_valid[step+1]),
        .next_index (step_next_index[step+1]),
        .out_valid  (step_valid[step+1]),
        .out_first  (step_first[step+1]),
        .out_last   (step_last[step+1]),
        .out_index  (step_index[step+1]),
        .out_payload(step_window[step+1]),
        .out_ovf    (step_ovf[step+1])
    );
  end

  // Drive the symbol outputs
  assign final_next_valid = step_next_valid[NUM_STEPS];

  always_comb begin
    for (int unsigned i = 0; i < PAIR_IDX_W; i++) begin
      final_next_k[i] = step_next_index[NUM_STEPS][PAIR_IDX_W-1-i];
    end
  end

  assign fft_valid = step_valid[NUM_STEPS];
  assign fft_first = step_first[NUM_STEPS];
  assign fft_last  = step_last[NUM_STEPS];
  assign fft_tag   = step_window[NUM_STEPS].tag;
  assign fft_exp   = step_window[NUM_STEPS].exponent;
  assign fft_ovf   = step_ovf[NUM_STEPS];

  always_comb begin
    for (int unsigned i = 0; i < PAIR_IDX_W; i++) begin
      fft_k[i] = step_index[NUM_STEPS][PAIR_IDX_W-1-i];
    end
  end

  // Parameter checks
  if (CFG.num_ant < 1 || CFG.num_ant > MAX_ANT) begin : g_cfg_check
    $error("ck_fft: antenna count out of range");
  end

  if (IN_W > DATA_W || unsigned'($bits(out_pair_t)) / 4 >= DATA_W) begin : g_width_check
    $error("ck_fft: samples must fit and bins must be narrower than the lane word");
  end

  // Windows arrive whole
  assert property (@(posedge clk) disable iff (!rst_n) in_first |-> in_valid)
  else $error("ck_fft: in_first without in_valid");

  assert property (@(posedge clk) disable iff (!rst_n)
                   head_valid && head_index != LAST_INDEX |-> in_valid && !in_first)
  else $error("ck_fft: window interrupted before its last pair");

  assert property (@(posedge clk) disable iff (!rst_n)
                   in_valid && !in_first |-> head_valid && head_index != LAST_INDEX)
  else $error("ck_fft: pair outside a window");

  // Symbols leave at the fixed latency
  assert property (@(posedge clk) disable iff (!rst_n) in_first |-> ##LATENCY fft_first)
  else $error("ck_fft: symbol did not leave %0d cycles after its first pair", LATENCY);

  // Output follows its announced position
  assert property (@(posedge clk) disable iff (!rst_n) final_next_valid |=> fft_valid)
  else $error("ck_fft: announced output position did not appear");

  assert property (@(posedge clk) disable iff (!rst_n) fft_valid |-> fft_k == $past(final_next_k))
  else $error("ck_fft: output position differs from the announced one");

  assert property (@(posedge clk) disable iff (!rst_n) fft_first |-> fft_valid)
  else $error("ck_fft: fft_first without fft_valid");

  assert property (@(posedge clk) disable iff (!rst_n) fft_valid |-> !$isunknown(fft_data))
  else $error("ck_fft: unknown bin data");

endmodule
