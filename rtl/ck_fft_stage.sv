// FFT delay-feedback stage

module ck_fft_stage
  import ck_pkg::*;
#(
    parameter int unsigned DELAY = 2,
    parameter bit ROTATE = 1'b0,
    parameter type word_t = ck_bin_t
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   next_valid,
    input  logic  [PAIR_IDX_W-1:0] next_index,
    input  logic                   in_shift,
    input  word_t                  in_data,
    output word_t                  out_data,
    output logic                   out_sat
);

  localparam int unsigned DATA_W = $bits(word_t) / 2;
  localparam int unsigned SUM_W = DATA_W + 2;
  localparam int unsigned SPAN_BIT = $clog2(DELAY);
  localparam int unsigned FLOP_MAX_BITS = 4096;

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [DATA_W-1:0] data_t;

  localparam sum_t DATA_MAX = sum_t'((1 << (DATA_W - 1)) - 1);
  localparam sum_t DATA_MIN = -sum_t'(1 << (DATA_W - 1));

  logic  early_butterfly;
  logic  butterfly;
  logic  shift;
  word_t a;
  sum_t  a_re;
  sum_t  a_im;
  sum_t  x_re;
  sum_t  x_im;
  sum_t  round_bit;
  sum_t  sum_re_d;
  sum_t  sum_im_d;
  sum_t  diff_re_d;
  sum_t  diff_im_d;
  sum_t  sum_re_q;
  sum_t  sum_im_q;
  sum_t  diff_re_q;
  sum_t  diff_im_q;
  sum_t  sum_re_s;
  sum_t  sum_im_s;
  sum_t  diff_re_s;
  sum_t  diff_im_s;
  logic  butterfly_q;
  logic  shift_q;
  word_t sum_word;
  word_t diff_word;
  logic  sum_sat;
  logic  diff_sat;
  word_t feed_q;

  // Return true when a value fits the lane word
  function automatic logic fits(input sum_t value);
    return value >= DATA_MIN && value <= DATA_MAX;
  endfunction

  // Saturate one shifted component
  function automatic data_t limit(input sum_t value);
    if (fits(value)) begin
      return data_t'(value);
    end
    return value[SUM_W-1] ? data_t'(DATA_MIN) : data_t'(DATA_MAX);
  endfunction

  // Decode the block position one cycle ahead
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_butterfly <= 1'b0;
    end else begin
      early_butterfly <= next_valid && next_index[SPAN_BIT];
    end
  end

  if (ROTATE) begin : g_rotate
    logic rotate;
    sum_t in_re;
    sum_t in_im;

    // Rotate the second word of a pair by -j where its block asks for it
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rotate <= 1'b0;
      end else begin
        rotate <= next_index[SPAN_BIT+1] && next_index[SPAN_BIT];
      end
    end

    assign in_re = SUM_W'(in_data.re);
    assign in_im = SUM_W'(in_data.im);

    // Register the rotated operand, so that the butterfly sees a plain word
    always_ff @(posedge clk) begin
      if (rotate) begin
        x_re <= in_im;
        x_im <= -in_re;
      end else begin
        x_re <= in_re;
        x_im <= in_im;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        butterfly <= 1'b0;
        shift     <= 1'b0;
      end else begin
        butterfly <= early_butterfly;
        shift     <= in_shift;
      end
    end

  end else begin : g_plain
    assign x_re = SUM_W'(in_data.re);
    assign x_im = SUM_W'(in_data.im);
    assign butterfly = early_butterfly;
    assign shift = in_shift;
  end

  // Add and subtract with the rounding constant
  assign a_re = SUM_W'(a.re);
  assign a_im = SUM_W'(a.im);
  assign round_bit = sum_t'(shift);

  always_comb begin
    sum_re_d  = a_re + x_re + round_bit;
    sum_im_d  = a_im + x_im + round_bit;
    diff_re_d = a_re - x_re + round_bit;
    diff_im_d = a_im - x_im + round_bit;
  end

  // Register the butterfly results
  always_ff @(posedge clk) begin
    sum_re_q  <= sum_re_d;
    sum_im_q  <= sum_im_d;
    diff_re_q <= diff_re_d;
    diff_im_q <= diff_im_d;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      butterfly_q <= 1'b0;
      shift_q     <= 1'b0;
    end else begin
      butterfly_q <= butterfly;
      shift_q     <= shift;
    end
  end

  // Finish the rounding shift
  // The rounding constant was added with the sum, so only the shift is left.
  assign sum_re_s = shift_q ? sum_re_q >>> 1 : sum_re_q;
  assign sum_im_s = shift_q ? sum_im_q >>> 1 : sum_im_q;
  assign diff_re_s = shift_q ? diff_re_q >>> 1 : diff_re_q;
  assign diff_im_s = shift_q ? diff_im_q >>> 1 : diff_im_q;

  // Limit the butterfly results
  assign sum_word.re = limit(sum_re_s);
  assign sum_word.im = limit(sum_im_s);
  assign diff_word.re = limit(diff_re_s);
  assign diff_word.im = limit(diff_im_s);

  assign sum_sat = !fits(sum_re_s) || !fits(sum_im_s);
  assign diff_sat = !fits(diff_re_s) || !fits(diff_im_s);

  // Register the saturation strobe beside the sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_sat <= 1'b0;
    end else begin
      out_sat <= butterfly_q && (sum_sat || diff_sat);
    end
  end

  if (DELAY == 1) begin : g_feedforward
    // Hold the first word of each pair and the pending difference
    always_ff @(posedge clk) begin
      a.re <= data_t'(x_re);
      a.im <= data_t'(x_im);
    end

    always_ff @(posedge clk) begin
      if (butterfly_q) begin
        out_data <= sum_word;
        feed_q   <= diff_word;
      end else begin
        out_data <= feed_q;
      end
    end

  end else begin : g_feedback
    word_t stored_q;
    word_t input_q;

    // Keep the words that pass beside the butterfly results
    // The choice is made after the adders, so the decode does not load them.
    always_ff @(posedge clk) begin
      stored_q   <= a;
      input_q.re <= data_t'(x_re);
      input_q.im <= data_t'(x_im);
    end

    // Emit the sum or the stored word, store the difference or the input
    always_ff @(posedge clk) begin
      if (butterfly_q) begin
        out_data <= sum_word;
        feed_q   <= diff_word;
      end else begin
        out_data <= stored_q;
        feed_q   <= input_q;
      end
    end

    // Close the loop through the delay line
    localparam int unsigned LINE = DELAY - 2;

    if (LINE == 0) begin : g_direct
      assign a = feed_q;
    end else if (LINE * unsigned'($bits(word_t)) <= FLOP_MAX_BITS) begin : g_flops
      word_t [LINE-1:0] line;

      always_ff @(posedge clk) begin
        line[0] <= feed_q;
        for (int unsigned i = 1; i < LINE; i++) begin
          line[i] <= line[i-1];
        end
      end

      assign a = line[LINE-1];
    end else begin : g_ram
      ck_fft_delay #(
          .WIDTH($bits(word_t)),
          .DELAY(LINE)
      ) u_delay (
          .clk     (clk),
          .rst_n   (rst_n),
          .in_data (feed_q),
          .out_data(a)
      );
    end
  end

  // Parameter checks
  if (DELAY == 0 || (DELAY & (DELAY - 1)) != 0 || SPAN_BIT + (ROTATE ? 1 : 0) >= PAIR_IDX_W) begin : g_span_check
    $error("ck_fft_stage: DELAY must be a power of two inside the window");
  end

  // Schedule bit holds for the whole window
  assert property (@(posedge clk) disable iff (!rst_n) butterfly |-> $stable(shift))
  else $error("ck_fft_stage: shift changed inside a window");

  // Every butterfly meets a stored word
  assert property (@(posedge clk) disable iff (!rst_n) butterfly |-> !$isunknown(a))
  else $error("ck_fft_stage: butterfly with an unwritten partner");

endmodule
